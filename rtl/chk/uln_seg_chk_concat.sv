`default_nettype none

module uln_seg_chk_concat
  import uln_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 8,
    parameter int unsigned REPORT_DEPTH = 4,
    localparam int unsigned CORE_ID_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1,
    localparam int unsigned MARK_W = 16
) (
    input logic clk,
    input logic rst_n,

    // items and result buffers
    input logic item_valid,
    input logic item_ready,
    input logic item_end,
    input logic [SLOT_W-1:0] item_slot,
    input logic [CORE_ID_W-1:0] item_core,
    input logic item_held,
    input uln_blk_status_t item_status,
    input logic [7:0] item_end_status,
    input logic rd_en,
    input logic [CORE_ID_W-1:0] rd_core,
    input logic res_done,
    input logic [CORE_ID_W-1:0] res_core,

    // writes
    input logic out_req_valid,
    input logic out_req_ready,
    input logic [AXI_ADDR_W-1:0] out_req_addr,
    input logic [DMA_LEN_W-1:0] out_req_len,
    input logic [SLOT_W-1:0] out_req_slot,
    input logic out_dat_valid,
    input logic out_dat_ready,
    input logic [AXI_DATA_W-1:0] out_dat_data,
    input logic [BEAT_COUNT_W-1:0] out_dat_count,
    input logic out_dat_last,
    input logic out_done_valid,
    input logic rep_req_valid,
    input logic rep_req_ready,
    input logic [AXI_ADDR_W-1:0] rep_req_addr,
    input logic [SLOT_W-1:0] rep_req_slot,
    input logic rep_dat_valid,
    input logic rep_dat_ready,
    input logic [31:0] rep_dat_word,
    input logic rep_done_valid,

    // completion
    input logic done_valid,
    input logic done_ready,
    input logic [SLOT_W-1:0] done_slot,
    input uln_job_result_t done_result,

    // queues and credits
    input logic beat_push,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count,
    input logic report_push,
    input logic [$clog2(REPORT_DEPTH+1)-1:0] report_count,
    input logic stage_b_valid,
    input logic stage_b_end,
    input logic stage_b_beat_credit,
    input logic stage_b_report_credit,
    input logic [4:0] beat_reserved,
    input logic [4:0] report_reserved,
    input logic summary_valid,
    input logic crc_push,
    input logic crc_room,
    input logic [MARK_W-1:0] out_issued,
    input logic [MARK_W-1:0] out_done,
    input logic [MARK_W-1:0] rep_issued,
    input logic [MARK_W-1:0] rep_done
);

  // handshakes
  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_ready |=> item_valid && $stable(
      item_end
  ) && $stable(
      item_slot
  ) && $stable(
      item_core
  ) && $stable(
      item_held
  ) && $stable(
      item_status
  ) && $stable(
      item_end_status
  ));

  a_out_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_req_valid && !out_req_ready |=> out_req_valid && $stable(
      out_req_addr
  ) && $stable(
      out_req_len
  ) && $stable(
      out_req_slot
  ));

  a_out_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dat_valid && !out_dat_ready |=> out_dat_valid && $stable(
      out_dat_data
  ) && $stable(
      out_dat_count
  ) && $stable(
      out_dat_last
  ));

  a_rep_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_valid && !rep_req_ready |=> rep_req_valid && $stable(
      rep_req_addr
  ) && $stable(
      rep_req_slot
  ));

  a_rep_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_dat_valid && !rep_dat_ready |=> rep_dat_valid && $stable(
      rep_dat_word
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_slot
  ) && $stable(
      done_result
  ));

  // beats carry whole words except at the end of a request
  a_out_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dat_valid |-> out_dat_count != '0 && out_dat_count <= BEAT_COUNT_W'(AXI_BYTES) &&
      (out_dat_last || out_dat_count == BEAT_COUNT_W'(AXI_BYTES)));

  a_out_req_size :
  assert property (@(posedge clk) disable iff (!rst_n) out_req_valid |-> out_req_len != '0);

  // queues never overflow, reservations never run out
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_count != ($clog2(
      BEAT_DEPTH + 1
  ))'(BEAT_DEPTH));

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) report_push |-> report_count != ($clog2(
      REPORT_DEPTH + 1
  ))'(REPORT_DEPTH));

  a_beat_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_b_valid && stage_b_beat_credit |-> beat_reserved != '0);

  a_report_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_b_valid && stage_b_report_credit |-> report_reserved != '0);

  a_beat_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push |-> stage_b_valid && stage_b_beat_credit);

  a_report_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_push |-> stage_b_valid && stage_b_report_credit);

  a_crc_room :
  assert property (@(posedge clk) disable iff (!rst_n) crc_push |-> crc_room);

  a_summary_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_b_valid && stage_b_end |-> summary_valid);

  // a done pulse always has a request to answer
  a_out_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) out_done_valid |-> out_issued != out_done);

  a_rep_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done_valid |-> rep_issued != rep_done);

  // result buffers are read and freed only while a taken block holds them
  logic [DEC_CORES-1:0] holding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding <= '0;
    end else begin
      for (int c = 0; c < int'(DEC_CORES); c++) begin
        if (res_done && res_core == CORE_ID_W'(c)) begin
          holding[c] <= 1'b0;
        end
      end
      if (item_valid && item_ready && !item_end && item_held) begin
        holding[item_core] <= 1'b1;
      end
    end
  end

  a_take_while_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_ready && !item_end && item_held |->
      !holding[item_core] || (res_done && res_core == item_core));

  a_read_holding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> holding[rd_core]);

  a_done_holding :
  assert property (@(posedge clk) disable iff (!rst_n) res_done |-> holding[res_core]);

endmodule

`default_nettype wire
