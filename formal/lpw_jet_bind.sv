bind lpw_jet_sorter lpw_jet_sorter_props #(.CANDIDATES(CANDIDATES)) u_sorter_props (.*);

bind lpw_jet_cluster lpw_jet_cluster_props #(
    .CANDIDATES(CANDIDATES),
    .JETS(JETS)
) u_cluster_props (.*);

bind lpw_jet_egress lpw_jet_egress_props #(.JETS(JETS)) u_egress_props (.*);
