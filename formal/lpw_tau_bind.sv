bind lpw_tau_ingest lpw_tau_ingest_props u_ingest_props (.*);

bind lpw_tau_lists lpw_tau_lists_props #(.LIST(LIST)) u_lists_props (.*);

bind lpw_tau_resolve lpw_tau_resolve_props #(.LIST(LIST)) u_resolve_props (.*);

bind lpw_tau_egress lpw_tau_egress_props #(.LIST(LIST)) u_egress_props (.*);

bind lpw_tau_control lpw_apb_props #(
    .req_t(lpw_tau_control_pkg::tau_reg_req_t),
    .rsp_t(lpw_tau_control_pkg::tau_reg_rsp_t)
) u_apb_props (
    .*,
    .issue(u_bridge.u_apb_port.issue),
    // a coverage build in Verilator cannot name the port's enum here, 2 is PortIdle
    .port_idle(u_bridge.u_apb_port.state == 2'd2),
    .core_live(u_bridge.u_apb_port.core_live),
    .req_phase(u_bridge.req_phase),
    .ack_seen(u_bridge.u_apb_port.ack_seen)
);
