bind lpw_pvf_assoc lpw_pvf_assoc_props #(.TRACKS(TRACKS)) u_assoc_props (.*);

bind lpw_pvf_egress lpw_pvf_egress_checks #(.TRACKS(TRACKS)) u_egress_checks (.*);
