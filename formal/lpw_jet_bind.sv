bind lpw_jet_sorter lpw_jet_sorter_props #(.CANDIDATES(CANDIDATES)) u_sorter_props (.*);

bind lpw_jet_cluster lpw_jet_cluster_props #(
    .CANDIDATES(CANDIDATES),
    .JETS(JETS)
) u_cluster_props (.*);

bind lpw_jet_egress lpw_jet_egress_props #(.JETS(JETS)) u_egress_props (.*);

bind lpw_jet_control lpw_apb_props #(
    .req_t(lpw_jet_control_pkg::jet_reg_req_t),
    .rsp_t(lpw_jet_control_pkg::jet_reg_rsp_t)
) u_apb_props (
    .*,
    .issue(u_bridge.u_apb_port.issue),
    // a coverage build in Verilator cannot name the port's enum here, 2 is PortIdle
    .port_idle(u_bridge.u_apb_port.state == 2'd2),
    .core_live(u_bridge.u_apb_port.core_live),
    .req_phase(u_bridge.req_phase),
    .ack_seen(u_bridge.u_apb_port.ack_seen)
);
