+incdir+rtl
rtl/pbm_pkg.sv
rtl/pbm_page_pkg.sv
rtl/pbm_ram_1r1w.sv
rtl/pbm_mux.sv
rtl/pbm_fifo.sv
rtl/pbm_ram_fifo.sv
rtl/pbm_append_buffer.sv
rtl/pbm_cover_checker.sv
rtl/pbm_find_first.sv
rtl/pbm_flush_seq.sv
rtl/pbm_head_cells.sv
rtl/pbm_head_egress.sv
rtl/pbm_head_lists.sv
rtl/pbm_head_pipeline.sv
rtl/pbm_head_read_cmds.sv
rtl/pbm_head_slots.sv
rtl/pbm_ingress.sv
rtl/pbm_leader_lists.sv
rtl/pbm_lookahead.sv
rtl/pbm_mem_port.sv
rtl/pbm_occupancy_counter.sv
rtl/pbm_page_alloc.sv
rtl/pbm_page_alloc_checker.sv
rtl/pbm_page_chains.sv
rtl/pbm_page_free_list.sv
rtl/pbm_page_links.sv
rtl/pbm_page_release.sv
rtl/pbm_page_splice.sv
rtl/pbm_read_address.sv
rtl/pbm_read_landing.sv
rtl/pbm_read_retire.sv
rtl/pbm_read_tracker.sv
rtl/pbm_regs.sv
rtl/pbm_replenish.sv
rtl/pbm_tail_lists.sv
rtl/pbm_tail_picks.sv
rtl/pbm_tail_counter.sv
rtl/pbm_tail_queue_flags.sv
rtl/pbm_tail_queue_reads.sv
rtl/pbm_tail_queue_state.sv
rtl/pbm_tail_decision.sv
rtl/pbm_tail_page_requests.sv
rtl/pbm_tail_reader.sv
rtl/pbm_tail_slots.sv
rtl/pbm_tail_writer.sv
rtl/pbm_tail_writer_checker.sv
rtl/pbm_tournament.sv
rtl/pbm_write_buffer.sv
rtl/pbm_write_table.sv
rtl/pbm_write_tracker.sv
rtl/pbm_top.sv
