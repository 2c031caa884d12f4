bind lpw_ingest lpw_ingest_props #(.LANES(LANES)) u_ingest_props (.*);

bind lpw_egress lpw_egress_checks #(.LANES(LANES)) u_egress_checks (.*);

bind lpw_control lpw_apb_props #(
    .req_t(lpw_control_pkg::reg_req_t),
    .rsp_t(lpw_control_pkg::reg_rsp_t)
) u_apb_props (
    .*,
    .issue(u_bridge.u_apb_port.issue),
    // a coverage build in Verilator cannot name the port's enum here, 2 is PortIdle
    .port_idle(u_bridge.u_apb_port.state == 2'd2),
    .core_live(u_bridge.u_apb_port.core_live),
    .req_phase(u_bridge.req_phase),
    .ack_seen(u_bridge.u_apb_port.ack_seen)
);
