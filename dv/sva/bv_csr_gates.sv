// shadow, control, interrupt and error counter registers
bind bv_csr_reg bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (WIDTH)
) u_pwr_reg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(gate_en),
    .update(load),
    .state(q)
);

// captured access and statistics request
bind bv_csr bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (APB_DATA_W + STRB_W + 13 + ENTRY_W + FIELD_W + INDEX_W + 1 + STAT_IDX_W)
) u_pwr_access_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(u_access_gate.en),
    .update(capture || stat_csr_ack),
    .state({
      acc_write,
      acc_err,
      acc_wdata,
      acc_strb,
      acc_global,
      acc_gprof,
      acc_qprof,
      acc_curve,
      acc_gsel,
      acc_qsel,
      acc_pfc,
      acc_gcnt,
      acc_qcnt,
      acc_total,
      acc_pool_use,
      acc_entry,
      acc_field,
      acc_index,
      csr_stat_req,
      csr_stat_index
    })
);

// active set
bind bv_csr_cfg bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (2 * CNT_W + EWMA_WEIGHT_W + NUM_GPROF * (3 * CNT_W + ALPHA_W + 1)
        + NUM_QPROF * (CNT_W + ALPHA_W + CURVE_SEL_W + 2) + (NUM_GROUPS + NUM_QUEUES) * PROF_SEL_W
        + NUM_CURVES * (NUM_K * CNT_W + NUM_SEGS * (PROB_W + SLOPE_W))
        + NUM_PORTS * (1 + QUANTA_W + REFRESH_W))
) u_pwr_active_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(u_active_gate.en),
    .update(commit_en),
    .state({
      cfg_shared_size,
      cfg_hdrm_size,
      cfg_ewma_weight,
      cfg_gprof_reserve,
      cfg_gprof_hdrm_limit,
      cfg_gprof_xon_offset,
      cfg_gprof_alpha,
      cfg_gprof_lossless,
      cfg_qprof_reserve,
      cfg_qprof_alpha,
      cfg_qprof_ecn_en,
      cfg_qprof_ewma_en,
      cfg_qprof_curve,
      cfg_gsel,
      cfg_qsel,
      cfg_curve_k,
      cfg_curve_p,
      cfg_curve_slope,
      cfg_pfc_en,
      cfg_pfc_quanta,
      cfg_pfc_refresh
    })
);
