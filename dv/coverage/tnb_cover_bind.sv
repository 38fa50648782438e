// Binds of the test plan's cover points into the design.
bind tnb_top tnb_cover_top u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_a_rx_tdata (i_a_rx_tdata),
    .i_a_rx_tlast (i_a_rx_tlast),
    .i_a_rx_tvalid(i_a_rx_tvalid),
    .i_a_rx_tready(o_a_rx_tready),
    .i_a_tx_tvalid(o_a_tx_tvalid),
    .i_a_tx_tready(i_a_tx_tready),
    .i_a_np_grant (o_a_np_grant),
    .i_a_link_up  (i_a_link_up),
    .i_b_rx_tdata (i_b_rx_tdata),
    .i_b_rx_tlast (i_b_rx_tlast),
    .i_b_rx_tvalid(i_b_rx_tvalid),
    .i_b_rx_tready(o_b_rx_tready),
    .i_b_tx_tvalid(o_b_tx_tvalid),
    .i_b_tx_tready(i_b_tx_tready),
    .i_b_np_grant (o_b_np_grant),
    .i_b_link_up  (i_b_link_up)
);

bind tnb_cfg tnb_cover_cfg u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_loc_valid  (i_loc_valid),
    .i_loc_req    (i_loc_req),
    .i_unexp_valid(i_unexp_valid)
);

bind tnb_cfg_space tnb_cover_space u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_err_cor       (i_err_cor),
    .i_err_nonfatal  (i_err_nonfatal),
    .i_err_fatal     (i_err_fatal),
    .i_raise_cor     (o_raise_cor),
    .i_raise_nonfatal(o_raise_nonfatal),
    .i_raise_fatal   (o_raise_fatal)
);

bind tnb_cfg_cplq tnb_cover_cplq u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_raise_cor     (i_raise_cor),
    .i_raise_nonfatal(i_raise_nonfatal),
    .i_raise_fatal   (i_raise_fatal),
    .i_open_kinds    (open_kinds)
);

bind tnb_rx_decode tnb_cover_decode u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .i_hdr      (i_hdr),
    .i_cfg_state(i_cfg_state)
);
