bind lpw_ingest lpw_ingest_props #(.LANES(LANES)) u_ingest_props (.*);

bind lpw_egress lpw_egress_checks #(.LANES(LANES)) u_egress_checks (.*);

bind lpw_control lpw_apb_props u_apb_props (
    .*,
    .issue(u_apb_port.issue),
    .port_idle(u_apb_port.state == u_apb_port.PortIdle),
    .core_live(u_apb_port.core_live),
    .ack_seen(u_apb_port.ack_seen)
);
