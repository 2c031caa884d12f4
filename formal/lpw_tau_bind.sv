bind lpw_tau_ingest lpw_tau_ingest_props u_ingest_props (.*);

bind lpw_tau_lists lpw_tau_lists_props #(.LIST(LIST)) u_lists_props (.*);

bind lpw_tau_resolve lpw_tau_resolve_props #(.LIST(LIST)) u_resolve_props (.*);

bind lpw_tau_egress lpw_tau_egress_props #(.LIST(LIST)) u_egress_props (.*);
