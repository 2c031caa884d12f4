bind lpw_apb_bridge lpw_apb_props #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .DATA_WIDTH(DATA_WIDTH),
    .STRB_WIDTH(STRB_WIDTH),
    .req_t(req_t),
    .rsp_t(rsp_t)
) u_apb_props (
    .*,
    .issue(u_apb_port.issue),
    // a coverage build in Verilator cannot name the port's enum here, 2 is PortIdle
    .port_idle(u_apb_port.state == 2'd2),
    .core_live(u_apb_port.core_live),
    .ack_seen(u_apb_port.ack_seen)
);
