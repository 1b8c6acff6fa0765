// =============================================================================
// tol_top.f : Toliman-BP source list, package first
// =============================================================================
rtl/tol_pkg.sv
rtl/tol_fifo.sv
rtl/tol_crc32.sv
rtl/tol_ram_1r1w.sv
rtl/tol_ram_1p.sv
rtl/fakeregfile_128x64.sv
rtl/fakeregfile_64x64.sv
rtl/fakeregfile_32x46.sv
rtl/fakeram7_256x256.sv
rtl/fakeram7_64x256.sv
rtl/fakeram7_128x64.sv
rtl/fakeram7_256x32.sv
rtl/tol_rr_arbiter.sv
rtl/tol_lse_table.sv
rtl/tol_lse.sv
rtl/tol_csr_counters.sv
rtl/tol_csr_table.sv
rtl/tol_csr_regs.sv
rtl/tol_csr.sv
rtl/tol_ingest_items.sv
rtl/tol_ingest_ring.sv
rtl/tol_ingest.sv
rtl/tol_gkp_llr_lane.sv
rtl/tol_gkp_llr.sv
rtl/tol_window_store.sv
rtl/tol_window_load.sv
rtl/tol_window_fifo.sv
rtl/tol_window_rounds.sv
rtl/tol_window_queue.sv
rtl/tol_window_readout.sv
rtl/tol_window_start.sv
rtl/tol_window.sv
rtl/tol_graph_tables.sv
rtl/tol_graph_columns.sv
rtl/tol_graph_walk.sv
rtl/tol_graph_hazard.sv
rtl/tol_graph_seq.sv
rtl/tol_graph.sv
rtl/tol_msgmem_pkg.sv
rtl/tol_msgmem_arb.sv
rtl/tol_msgmem_port.sv
rtl/tol_msgmem_read_mux.sv
rtl/tol_msgmem_write_mux.sv
rtl/tol_msgmem_return_mux.sv
rtl/tol_msgmem_bank.sv
rtl/tol_msgmem_log.sv
rtl/tol_msgmem_msg.sv
rtl/tol_msgmem.sv
rtl/tol_vnp.sv
rtl/tol_cnp_boxplus.sv
rtl/tol_cnp_sp.sv
rtl/tol_cnp_delay.sv
rtl/tol_cnp_row.sv
rtl/tol_cnp.sv
rtl/tol_iterctl_budget.sv
rtl/tol_iterctl_measure.sv
rtl/tol_iterctl.sv
rtl/tol_decimate.sv
rtl/tol_osd_seeds.sv
rtl/tol_osd_vars.sv
rtl/tol_osd_checks.sv
rtl/tol_osd_elim.sv
rtl/tol_osd_write.sv
rtl/tol_osd.sv
rtl/tol_bp_engine.sv
rtl/tol_commit_mask.sv
rtl/tol_commit.sv
rtl/tol_top.sv
