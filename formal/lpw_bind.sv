bind lpw_ingest lpw_ingest_props #(.LANES(LANES)) u_ingest_props (.*);

bind lpw_egress lpw_egress_checks #(.LANES(LANES)) u_egress_checks (.*);
