bind lpw_ingest lpw_ingest_props #(.LANES(LANES)) u_ingest_props (.*);

bind lpw_egress lpw_egress_checks #(.LANES(LANES)) u_egress_checks (.*);

bind lpw_control lpw_apb_props u_apb_props (
    .*,
    .issue(u_bridge.u_apb_port.issue),
    .port_idle(u_bridge.u_apb_port.state == u_bridge.u_apb_port.PortIdle),
    .core_live(u_bridge.u_apb_port.core_live),
    .req_phase(u_bridge.req_phase),
    .ack_seen(u_bridge.u_apb_port.ack_seen)
);
