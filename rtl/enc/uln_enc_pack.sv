module uln_enc_pack
  import uln_pkg::*;
  import uln_rm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic chunk_valid,
    output logic chunk_ready,
    input rm_chunk_t chunk,

    output logic beat_valid,
    input logic beat_ready,
    output enc_beat_t beat,

    output logic group_valid,
    input logic group_ready,
    output logic [GROUP_LEN_W-1:0] group_len
);

  // the beat queue stays within the 4,096-bit limit for arrays built from flops
  localparam int unsigned BEAT_DEPTH = 6;

  // queue levels stay open, room is checked at every push
  /* verilator lint_off PINCONNECTEMPTY */
  localparam int unsigned FILL_W = $clog2(AXI_DATA_W);
  localparam int unsigned GROUP_W = $clog2(GROUP_BEATS);

  typedef enum logic [1:0] {
    M_DATA,
    M_PARTIAL,
    M_CLOSE,
    M_END
  } merge_state_e;

  // stage S, the chunk shifted to the fill position
  logic s_valid;
  logic s_free;
  logic s_cross;
  logic s_end;
  logic [FILL_W-1:0] s_fill;
  logic [2*AXI_DATA_W-1:0] s_bits;
  logic [SLOT_W-1:0] s_slot;
  logic [7:0] s_end_status;
  logic [BLOCK_W-1:0] s_blocks;
  logic [FILL_W-1:0] fill;
  logic [FILL_W:0] fill_sum;

  // stage M
  merge_state_e m_state;
  logic m_take;
  logic [AXI_DATA_W-1:0] acc;
  logic [2*AXI_DATA_W-1:0] merged;

  // beat held back until it is known whether it closes its group
  logic held_valid;
  logic [AXI_DATA_W-1:0] held_bits;
  logic [BEAT_COUNT_W-1:0] held_bytes;
  logic [SLOT_W-1:0] held_slot;
  logic [GROUP_W-1:0] group_index;
  logic [GROUP_LEN_W-1:0] group_bytes;

  logic beat_room;
  logic group_room;
  logic push;
  logic push_last;
  logic push_marker;
  logic hold_new;
  logic [AXI_DATA_W-1:0] new_bits;
  logic [BEAT_COUNT_W-1:0] new_bytes;
  enc_beat_t push_beat;
  logic [GROUP_LEN_W-1:0] push_group_len;

  assign fill_sum = {1'b0, fill} + (FILL_W + 1)'(chunk.len);
  assign chunk_ready = s_free;
  assign merged = {AXI_DATA_W'(0), acc} | s_bits;

  // stage S
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      fill <= '0;
    end else if (s_free) begin
      s_valid <= chunk_valid;
      if (chunk_valid) begin
        fill <= chunk.job_end ? '0 : fill_sum[FILL_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_free && chunk_valid) begin
      s_slot <= chunk.slot;
      s_end_status <= chunk.end_status;
      s_blocks <= chunk.blocks;
      s_end <= chunk.job_end;
      s_cross <= !chunk.job_end && fill_sum[FILL_W];
      s_fill <= fill;
      s_bits <= chunk.job_end ? '0 : ((2 * AXI_DATA_W)'(chunk.bits) << fill);
    end
  end

  // stage M steps: data chunks, then at a job end the partial beat, the group close and the
  // job end entry, each step waiting for queue room
  always_comb begin
    m_take = 1'b0;
    hold_new = 1'b0;
    push = 1'b0;
    push_last = 1'b0;
    push_marker = 1'b0;
    new_bits = merged[AXI_DATA_W-1:0];
    new_bytes = BEAT_COUNT_W'(AXI_BYTES);
    if (s_valid) begin
      unique case (m_state)
        M_DATA: begin
          if (s_end) begin
            m_take = 1'b0;
          end else if (!s_cross) begin
            m_take = 1'b1;
          end else begin
            hold_new = !held_valid || (beat_room && group_room);
            push = held_valid && hold_new;
            push_last = (group_index == GROUP_W'(GROUP_BEATS - 1));
            m_take = hold_new;
          end
        end
        M_PARTIAL: begin
          new_bits = acc;
          new_bytes = BEAT_COUNT_W'((32'(s_fill) + 7) >> 3);
          hold_new = !held_valid || (beat_room && group_room);
          push = held_valid && hold_new;
          push_last = (group_index == GROUP_W'(GROUP_BEATS - 1));
        end
        M_CLOSE: begin
          push = held_valid && beat_room && group_room;
          push_last = 1'b1;
        end
        M_END: begin
          push = beat_room;
          push_marker = 1'b1;
          m_take = beat_room;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_state <= M_DATA;
      acc <= '0;
      held_valid <= 1'b0;
      group_index <= '0;
      group_bytes <= '0;
    end else begin
      if (m_take && m_state == M_DATA) begin
        acc <= s_cross ? merged[AXI_DATA_W+:AXI_DATA_W] : merged[AXI_DATA_W-1:0];
      end

      unique case (m_state)
        M_DATA: begin
          if (s_valid && s_end) begin
            m_state <= (s_fill != '0) ? M_PARTIAL : M_CLOSE;
          end
        end
        M_PARTIAL: if (hold_new) m_state <= M_CLOSE;
        M_CLOSE:   if (!held_valid || push) m_state <= M_END;
        M_END: begin
          if (push) begin
            m_state <= M_DATA;
            acc <= '0;
          end
        end
        default:   m_state <= M_DATA;
      endcase

      if (hold_new) begin
        held_valid <= 1'b1;
      end else if (push && !push_marker) begin
        held_valid <= 1'b0;
      end

      if (push && !push_marker) begin
        group_index <= push_last ? '0 : group_index + 1'b1;
        group_bytes <= push_last ? '0 : push_group_len;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_new) begin
      held_bits  <= new_bits;
      held_bytes <= new_bytes;
      held_slot  <= s_slot;
    end
  end

  assign s_free = !s_valid || m_take;
  assign push_group_len = group_bytes + GROUP_LEN_W'(held_bytes);

  // stream bit 8 m + i goes to byte lane m, bit 7 - i
  always_comb begin
    push_beat = '0;
    push_beat.slot = held_slot;
    if (push_marker) begin
      push_beat.job_end = 1'b1;
      push_beat.slot = s_slot;
      push_beat.end_status = s_end_status;
      push_beat.blocks = s_blocks;
    end else begin
      push_beat.group_first = (group_index == '0);
      push_beat.group_last = push_last;
      push_beat.bytes = held_bytes;
      for (int m = 0; m < int'(AXI_BYTES); m++) begin
        for (int i = 0; i < 8; i++) begin
          push_beat.data[8*m+7-i] = held_bits[8*m+i];
        end
      end
    end
  end

  uln_fifo #(
      .WIDTH($bits(enc_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push),
      .push_ready(beat_room),
      .push_data(push_beat),
      .pop_valid(beat_valid),
      .pop_ready(beat_ready),
      .pop_data(beat),
      .count()
  );

  uln_fifo #(
      .WIDTH(GROUP_LEN_W),
      .DEPTH(BEAT_DEPTH)
  ) u_groups (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push && !push_marker && push_last),
      .push_ready(group_room),
      .push_data(push_group_len),
      .pop_valid(group_valid),
      .pop_ready(group_ready),
      .pop_data(group_len),
      .count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
