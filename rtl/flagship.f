rtl/lib/cal_bits_pkg.sv
rtl/cal_pkg.sv
rtl/cal_regs_pkg.sv
rtl/hash/cal_hash_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1p.sv
rtl/lib/cal_ram_1r1w.sv
rtl/lib/cal_clock_gate.sv
rtl/lib/cal_reset_sync.sv
rtl/store/cal_store_variants.sv
rtl/store/cal_store_table.sv
rtl/store/cal_store_validate.sv
rtl/store/cal_store_swap.sv
rtl/store/cal_store_apb.sv
rtl/store/cal_cfg_store.sv
rtl/calendar/cal_tick_queue.sv
rtl/calendar/cal_occasion_eval.sv
rtl/calendar/cal_plan_issue.sv
rtl/calendar/cal_calendar.sv
rtl/hash/cal_level_setup.sv
rtl/hash/cal_cand_setup.sv
rtl/hash/cal_cand_stream.sv
rtl/hash/cal_mod_mult.sv
rtl/hash/cal_y_datapath.sv
rtl/hash/cal_y_unit.sv
rtl/hash/cal_hash.sv
rtl/tracker/cal_tracker.sv
rtl/budget/cal_budget_order.sv
rtl/budget/cal_budget_fetch.sv
rtl/budget/cal_budget_emit.sv
rtl/budget/cal_budget_pending.sv
rtl/budget/cal_budget.sv
rtl/emitter/cal_id_pool.sv
rtl/emitter/cal_lane_out.sv
rtl/emitter/cal_emit_entry.sv
rtl/emitter/cal_emit_lanes.sv
rtl/emitter/cal_emit_close.sv
rtl/emitter/cal_emitter.sv
rtl/feedback/cal_fb_pkg.sv
rtl/feedback/cal_fb_pipe.sv
rtl/feedback/cal_fb_cell.sv
rtl/feedback/cal_fb_age.sv
rtl/feedback/cal_fb_counter.sv
rtl/feedback/cal_fb_events.sv
rtl/feedback/cal_fb_regs.sv
rtl/feedback/cal_feedback.sv
rtl/cal_power.sv
rtl/cal_top.sv
rtl/cal_flagship.sv
