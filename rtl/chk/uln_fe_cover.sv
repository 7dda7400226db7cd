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
    input logic reserve_valid,
    input logic [SLOT_W-1:0] reserve_slot,
    input logic release_valid,
    input logic [SLOT_W-1:0] release_slot,
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    input logic take_valid,
    input logic [SLOT_W-1:0] take_slot,
    input logic free_valid,
    input logic [SLOT_W-1:0] free_slot,
    input logic [MAX_JOB_SLOTS-1:0] slot_harq,
    input logic [MAX_JOB_SLOTS-1:0] harq_allow,
    input logic harq_full_event,
    input logic [NUM_QUEUES-1:0] arb_request,
    input logic [NUM_QUEUES-1:0] arb_strict,
    input logic [7:0] arb_weight[NUM_QUEUES],
    input logic grant_take,
    input logic [QUEUE_W-1:0] grant_queue,
    input logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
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

  // held and dispatched slots
  // The job table keeps this state inside, so the cover follows the same slot handshakes to avoid
  // hierarchical reads in its bind. The updates take the table's order, in which a free wins over
  // a copy and a copy over a take.
  logic [MAX_JOB_SLOTS-1:0] slot_held;
  logic [MAX_JOB_SLOTS-1:0] slot_dispatched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_held <= '0;
      slot_dispatched <= '0;
    end else begin
      for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
        if ((reserve_valid && reserve_slot == SLOT_W'(s)) ||
            (release_valid && release_slot == SLOT_W'(s))) begin
          slot_held[s] <= 1'b0;
        end
        if (copy_valid && copy_slot == SLOT_W'(s)) begin
          slot_held[s] <= 1'b1;
          slot_dispatched[s] <= 1'b0;
        end else if (take_valid && take_slot == SLOT_W'(s)) begin
          slot_dispatched[s] <= 1'b1;
        end
        if (free_valid && free_slot == SLOT_W'(s)) begin
          slot_held[s] <= 1'b0;
          slot_dispatched[s] <= 1'b0;
        end
      end
    end
  end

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

  // quiesce with jobs in slots
  c_quiesce_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_quiesce && slot_busy != '0);

endmodule

`default_nettype wire
