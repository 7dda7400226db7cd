`default_nettype none

module uln_fe_cover
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reg_write,
    input logic [AXIL_DATA_W/8-1:0] reg_strb,
    input logic dispatch_fire,
    input uln_job_t dispatch_job,
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic [MAX_JOB_SLOTS-1:0] slot_held,
    input logic [MAX_JOB_SLOTS-1:0] slot_dispatched,
    input logic [MAX_JOB_SLOTS-1:0] slot_harq,
    input logic [MAX_JOB_SLOTS-1:0] harq_allow,
    input logic harq_full_event,
    input logic abort_decide,
    input logic abort_kill,
    input logic abort_refuse_slot,
    input logic abort_posted,
    input logic [PENDING_ABORTS-1:0] abort_duplicate,
    input logic [PENDING_ABORTS-1:0] abort_free_entry,
    input logic [PENDING_ABORTS-1:0] pending_valid,
    input logic [NUM_QUEUES-1:0] arb_request,
    input logic [NUM_QUEUES-1:0] arb_strict,
    input logic [7:0] arb_weight[NUM_QUEUES],
    input logic grant_take,
    input logic [QUEUE_W-1:0] grant_queue,
    input logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    input logic cpl_ring_full,
    input logic cpl_enable,
    input logic [RING_IDX_W-1:0] cpl_prod,
    input logic [RING_IDX_W-1:0] cpl_cons,
    input logic irq_completion,
    input logic irq_count_hit,
    input logic irq_timer_hit,
    input logic [31:0] coal_timer,
    input logic ctrl_quiesce,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy
);

  logic decode_fire;
  logic encode_fire;
  uln_desc_t desc;

  assign desc = dispatch_job.desc;
  assign decode_fire = dispatch_fire && (desc.opcode == OP_DECODE);
  assign encode_fire = dispatch_fire && (desc.opcode == OP_ENCODE);

  // register writes
  c_write_without_byte0 :
  cover property (@(posedge clk) disable iff (!rst_n) reg_write && !reg_strb[0] && reg_strb != '0);

  // redundancy versions and modulation orders, one point each because Verilator merges the
  // points of a generate loop into one
  c_decode_rv0 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.rv == 2'd0);
  c_encode_rv0 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.rv == 2'd0);
  c_decode_rv1 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.rv == 2'd1);
  c_encode_rv1 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.rv == 2'd1);
  c_decode_rv2 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.rv == 2'd2);
  c_encode_rv2 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.rv == 2'd2);
  c_decode_rv3 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.rv == 2'd3);
  c_encode_rv3 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.rv == 2'd3);
  c_decode_qm1 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.qm == 4'd1);
  c_encode_qm1 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.qm == 4'd1);
  c_decode_qm2 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.qm == 4'd2);
  c_encode_qm2 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.qm == 4'd2);
  c_decode_qm4 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.qm == 4'd4);
  c_encode_qm4 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.qm == 4'd4);
  c_decode_qm6 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.qm == 4'd6);
  c_encode_qm6 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.qm == 4'd6);
  c_decode_qm8 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.qm == 4'd8);
  c_encode_qm8 :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.qm == 4'd8);

  // job features
  c_decode_lbrm :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.lbrm_en);
  c_encode_lbrm :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.lbrm_en);
  c_decode_retry :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.retry_en);
  c_decode_csi :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.csi_en);
  c_encode_g_odd :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.g[2:0] != '0);
  c_encode_out_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) encode_fire && desc.out_addr[5:0] != '0);

  // a first transmission that starts mid-buffer finds the soft buffer empty
  c_harq_first_rv_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_fire && desc.harq_en && desc.harq_first && desc.rv != 2'd0);
  c_harq_combine :
  cover property (@(posedge clk) disable iff (!rst_n) decode_fire && desc.harq_en && !desc.harq_first);

  // encode and decode in one ring
  logic [NUM_QUEUES-1:0] last_encode;
  logic [NUM_QUEUES-1:0] seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_encode <= '0;
      seen <= '0;
    end else if (dispatch_fire) begin
      last_encode[dispatch_job.queue_id] <= (desc.opcode == OP_ENCODE);
      seen[dispatch_job.queue_id] <= 1'b1;
    end
  end

  c_ring_mixed_ops :
  cover property (@(posedge clk) disable iff (!rst_n)
      dispatch_fire && seen[dispatch_job.queue_id] &&
      (last_encode[dispatch_job.queue_id] != (desc.opcode == OP_ENCODE)));

  // kills ahead of dispatch and of a held HARQ job
  c_kill_before_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n) (kill & slot_held & ~slot_dispatched) != '0);
  c_kill_harq_job :
  cover property (@(posedge clk) disable iff (!rst_n) (kill & slot_dispatched & slot_harq) != '0);

  // HARQ ownership
  c_harq_held_other_passes :
  cover property (@(posedge clk) disable iff (!rst_n)
      dispatch_fire && (slot_held & ~slot_dispatched & slot_harq & ~harq_allow) != '0);
  c_harq_invalid_full :
  cover property (@(posedge clk) disable iff (!rst_n) harq_full_event);

  // abort outcomes
  c_abort_killed :
  cover property (@(posedge clk) disable iff (!rst_n) abort_decide && abort_kill);
  c_abort_refused_committed :
  cover property (@(posedge clk) disable iff (!rst_n) abort_decide && !abort_kill && abort_refuse_slot);
  c_abort_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_decide && !abort_kill && !abort_refuse_slot && abort_posted && abort_duplicate == '0 &&
      abort_free_entry != '0);
  c_abort_pending_again :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_decide && !abort_kill && !abort_refuse_slot && abort_posted && abort_duplicate != '0);
  c_abort_refused_unposted :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_decide && !abort_kill && !abort_refuse_slot && !abort_posted);
  c_abort_refused_table_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_decide && !abort_kill && !abort_refuse_slot && abort_posted && abort_duplicate == '0 &&
      abort_free_entry == '0 && pending_valid == '1);

  // arbitration
  logic weight_zero_grant;
  logic strict_over_weighted;

  assign weight_zero_grant = grant_take && !arb_strict[grant_queue] && arb_weight[grant_queue] == '0 &&
      (arb_request & ~arb_strict & ~(NUM_QUEUES'(1) << grant_queue)) != '0;
  assign strict_over_weighted = grant_take && arb_strict[grant_queue] &&
      (arb_request & ~arb_strict) != '0;

  c_arb_weight_zero :
  cover property (@(posedge clk) disable iff (!rst_n) weight_zero_grant);
  c_arb_strict_over_weighted :
  cover property (@(posedge clk) disable iff (!rst_n) strict_over_weighted);

  // ring wrap
  logic [RING_IDX_W-1:0] cons_before[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] ring_wrap;

  always_ff @(posedge clk) begin
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      cons_before[q] <= ring_cons[q];
    end
  end

  always_comb begin
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      ring_wrap[q] = (ring_cons[q] == '0) && (cons_before[q] == ring_size[q] - 1'b1) &&
          (ring_size[q] > RING_IDX_W'(1));
    end
  end

  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ring_wrap != '0);

  // completion ring and interrupts
  c_cpl_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_ring_full && cpl_enable && cpl_prod != cpl_cons);
  c_irq_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_completion && irq_count_hit && !irq_timer_hit && coal_timer == '0);
  c_irq_count_before_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_completion && irq_count_hit && !irq_timer_hit && coal_timer != '0);
  c_irq_timer :
  cover property (@(posedge clk) disable iff (!rst_n) !irq_completion && irq_timer_hit && !irq_count_hit);

  // quiesce with jobs in slots
  c_quiesce_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_quiesce && slot_busy != '0);

endmodule

`default_nettype wire
