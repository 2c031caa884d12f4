bind lpw_pvf_assoc lpw_pvf_assoc_props #(.TRACKS(TRACKS)) u_assoc_props (.*);

bind lpw_pvf_egress lpw_pvf_egress_checks #(.TRACKS(TRACKS)) u_egress_checks (.*);

bind lpw_pvf_control lpw_apb_props #(
    .req_t(lpw_pvf_control_pkg::pvf_reg_req_t),
    .rsp_t(lpw_pvf_control_pkg::pvf_reg_rsp_t)
) u_apb_props (
    .*,
    .issue(u_bridge.u_apb_port.issue),
    // a coverage build in Verilator cannot name the port's enum here, 2 is PortIdle
    .port_idle(u_bridge.u_apb_port.state == 2'd2),
    .core_live(u_bridge.u_apb_port.core_live),
    .req_phase(u_bridge.req_phase),
    .ack_seen(u_bridge.u_apb_port.ack_seen)
);
