`default_nettype none

bind uln_job_fe uln_fe_cover u_fe_cover (
    .clk(clk),
    .rst_n(rst_n),
    .reg_write(s_axil_wvalid && s_axil_wready),
    .reg_strb(s_axil_wstrb),
    .dispatch_fire(dispatch.valid && dispatch.ready),
    .dispatch_job(dispatch.job),
    .kill(kill),
    .reserve_valid(reserve_valid),
    .reserve_slot(reserve_slot),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .copy_valid(copy_valid),
    .copy_slot(copy_slot),
    .take_valid(take_valid),
    .take_slot(take_slot),
    .free_valid(free_valid),
    .free_slot(free_slot_done),
    .slot_harq(slot_harq),
    .harq_allow(dispatch_allow),
    .harq_full_event(harq_full_event),
    .arb_request(arb_request),
    .arb_strict(arb_strict),
    .arb_weight(arb_weight),
    .grant_take(grant_take),
    .grant_queue(grant_queue),
    .ring_cons(ring_cons),
    .ring_size(ring_size),
    .ctrl_quiesce(ctrl_quiesce),
    .slot_busy(slot_busy)
);

bind uln_job_table uln_fe_cover_abort u_fe_cover_abort (
    .clk(clk),
    .rst_n(rst_n),
    .abort_decide(abort_done),
    .abort_kill(ab_kill),
    .abort_refuse_slot(ab_refuse_slot),
    .abort_posted(ab_posted),
    .abort_duplicate(ab_duplicate),
    .abort_free_entry(ab_free_entry),
    .pending_valid(pending_valid),
    .abort_over_bus_kill(kill_by_abort & bus_kill_in_abort)
);

bind uln_harq_lock uln_fe_cover_lock u_fe_cover_lock (
    .clk(clk),
    .rst_n(rst_n),
    .first_done(commit_valid && slot_harq[commit_slot] && slot_first[commit_slot]
        && slot_decoded[commit_slot]),
    .first_overtaken(commit_overtaken)
);

bind uln_completion uln_fe_cover_cpl u_fe_cover_cpl (
    .clk(clk),
    .rst_n(rst_n),
    .ring_full(ring_full),
    .cpl_enable(cpl_enable),
    .cpl_prod(cpl_prod),
    .cpl_cons(cpl_cons)
);

bind uln_irq_coalesce uln_fe_cover_irq u_fe_cover_irq (
    .clk(clk),
    .rst_n(rst_n),
    .completion(completion),
    .count_hit(count_hit),
    .timer_hit(timer_hit),
    .coal_timer(coal_timer)
);

bind uln_seg_calc uln_seg_cover u_seg_cover (
    .clk(clk),
    .rst_n(rst_n),
    .blk_fire(blk.valid && blk.ready && (blk.kind == TOK_BLOCK)),
    .blk_params(blk.params),
    .encode(opcode == OP_ENCODE),
    .k0_step((state == MUL_K0) && mul_done),
    .bg2(bg2),
    .rv(rv),
    .rule_error({
      (state == E_CHECK) && (((blocks_up != blocks) ? e_hi[31:E_W] : e_lo[31:E_W]) != '0),
      (state == DIV_E) && div_finish && ((div_quotient[DIV_W-1:E_W] != '0) || (div_quotient == '0)),
      (state == DIV_SYMBOLS) && div_finish && (div_remainder != '0),
      (state == STRIDE_CHECK) && (harq_bytes > harq_stride),
      (state == NCB_CHECK) && (ncb_end <= (N_W + 1)'(k)),
      (state == MUL_K) && (zc > ZC_W'(LANES)),
      (state == BLOCKS_KNOWN) && field_error,
      (state == CHECK) && !opcode_bad && !unsupported && tbs_bad,
      (state == CHECK) && !opcode_bad && unsupported,
      (state == CHECK) && opcode_bad
    }),
    .kill_calc(slot_killed && (state != IDLE) && (state != EMIT) && (state != JOB_END)),
    .kill_emit(slot_killed && (state == EMIT) && out_free),
    .harq_format(harq_format),
    .stride_error((state == STRIDE_CHECK) && (harq_bytes > harq_stride)),
    .job_format(job_format)
);

bind uln_dec_seq uln_seq_cover u_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .out_of_order(order_valid && !order_head.job_end && !order_head.dropped &&
                  !core_res_valid[head_core] && core_res_valid[!head_core] &&
                  (core_res_slot[!head_core] == order_head.slot) &&
                  (core_res_block[!head_core] > order_head.params.block)),
    .both_decoding(((bank_state[0][0] == BANK_DECODING) || (bank_state[0][1] == BANK_DECODING)) &&
                   ((bank_state[1][0] == BANK_DECODING) || (bank_state[1][1] == BANK_DECODING))),
    .kill_token(tok_valid && (tok_kind == TOK_BLOCK) && kill[tok_slot]),
    .kill_loaded(loaded_drop != '0),
    .kill_item(cb.item_valid && cb.item_ready && !cb.item_end && kill[cb.item_slot])
);

bind uln_dec_core uln_core_cover u_core_cover (
    .clk(clk),
    .rst_n(rst_n),
    .stop(stop),
    .iterations(iterations),
    .retry_start((state == ST_VERDICT) && retry_wanted && !killed),
    .kill_start((state == ST_IDLE) && ctl.start_valid && kill[ctl.start_slot]),
    .kill_decode((state == ST_DECODE) && kill[slot]),
    .kill_unload(((state == ST_UNLOAD_WAIT) || (state == ST_UNLOAD)) && kill[slot]),
    .chan_read(chan_rd_en && chan_rd_take)
);

bind uln_harq_pass uln_harq_cover #(
    .LANES(LANES)
) u_harq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .block_take(block_take),
    .block_harq(block.info.harq),
    .block_first(block.info.first),
    .block_index(block.info.block),
    .block_format(block.info.format),
    .format(ctx_format),
    .expand_valid(s1_valid && !s1_first),
    .expand_lane_valid(s1_lane_valid),
    .stored_code(stored_code),
    .combine_valid(s2_valid),
    .combining(combining),
    .lane_valid(s2_lane_valid),
    .lane_filler(s2_filler),
    .held(combine_h),
    .incoming(combine_x),
    .kill_pass((state != PASS_IDLE) && kill[ctx_slot]),
    .kill_writeback((entry_valid[0] && kill[entry_slot[0]]) || (entry_valid[1] && kill[entry_slot[1]])
        || (entry_valid[2] && kill[entry_slot[2]]) || (entry_valid[3] && kill[entry_slot[3]])
        || (entry_valid[4] && kill[entry_slot[4]]))
);

bind uln_top uln_rr_cover u_rr_cover (
    .clk(clk),
    .rst_n(rst_n),
    .kill(kill),
    .cmd_fire(fill_rr.cmd_valid && fill_rr.cmd_ready),
    .cmd_slot(fill_rr.cmd_slot),
    .done(fill_rr.done_valid),
    .llr_beat(data_rd[RD_LLR].rsp_valid && data_rd[RD_LLR].rsp_ready),
    .llr_data(data_rd[RD_LLR].rsp_data)
);

bind uln_tb_segment uln_enc_cover u_enc_cover (
    .clk(clk),
    .rst_n(rst_n),
    .tb_crc_spill((beat_state == BEAT_SPILL) && stream_room),
    .block_crc(build_state == B_CRC),
    .kill_read(job_valid && kill[job_slot])
);

bind uln_enc_path uln_enc_out_cover u_enc_cover (
    .clk(clk),
    .rst_n(rst_n),
    .kill(kill),
    .req_valid(coded_wr.req_valid),
    .req_ready(coded_wr.req_ready),
    .req_slot(coded_wr.req_slot),
    .dat_valid(coded_wr.dat_valid),
    .dat_ready(coded_wr.dat_ready),
    .dat_last(coded_wr.dat_last)
);

bind uln_top uln_job_cover #(
    .HARQ_EN(HARQ_EN)
) u_job_cover (
    .clk(clk),
    .rst_n(rst_n),
    .slot_job(slot_job),
    .dispatch_fire(dispatch.valid && dispatch.ready),
    .dispatch_slot(dispatch.slot),
    .done_fire(job_done.valid && job_done.ready),
    .done_slot(job_done.slot),
    .done_status(job_done.result.status),
    .harq_write_fire(harq_wr[0].req_valid && harq_wr[0].req_ready),
    .harq_write_slot(harq_wr[0].req_slot)
);

`default_nettype wire
