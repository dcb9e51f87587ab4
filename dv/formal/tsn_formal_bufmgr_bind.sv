// cell conservation in every simulation of the buffer manager that lists this file, and in its
// proof
`ifndef TSN_FORMAL_PROVE
`define TSN_FORMAL_PROVE '1
`endif

bind tsn_bufmgr tsn_formal_bufmgr_check #(
    .Cfg  (Cfg),
    .Prove(`TSN_FORMAL_PROVE)
) u_conservation (
    .clk          (clk),
    .rst_n        (rst_n),
`ifdef FORMAL
    // The proof injects no error, and the RAM error flags would pull the cell data into it.
    .ecc_error    (1'b0),
`else
    // An uncorrectable word of a data bank (errors 0 to 3) or of an admission count loses no
    // cell, so only the link, release count, free FIFO and queue RAMs stop the checks.
    .ecc_error    (err_double[AdmRamBase-1:4] != '0),
`endif
    .wr_fire      (cell_wr_valid && cell_wr_ready),
    .wr_cell      (alloc_cell),
    .wr_link_valid(cell_wr_link_valid),
    .wr_link_prev (cell_wr_link_prev),
    .adm_drop     (adm_drop_valid && adm_drop_ready),
    .adm_drop_desc(adm_drop_desc),
    .enq_fire     (enq_valid && enq_ready),
    .enq_desc     (enq_desc),
    .deq_rsp_valid(deq_rsp_valid),
    .deq_rsp      (deq_rsp),
    .release_fire (release_valid && release_ready),
    .release_req  (release_req),
    .requeue_fire (requeue_valid && requeue_ready),
    .requeue_req  (requeue_req),
    .step         (u_cells.u_release.execute),
    .step_cell    (u_cells.u_release.step2_q.cell_id),
    .step_count   (u_cells.u_release.count_base),
    .step_frees   (u_cells.u_release.frees),
    .push_valid   (u_cells.push_valid),
    .push_cell    (u_cells.push_cell),
    .free_cells   (free_cells),
    .returns_idle (drop_empty && !enq_drop_valid && release_ready && !u_cells.u_release.busy_q)
);
