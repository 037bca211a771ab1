// Backlog count property of every multicast row
bind rdg_mcam_row rdg_mcam_count_props u_count_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fanout_i    (fanout_q),
    .copy_count_i(copy_count_q)
);
