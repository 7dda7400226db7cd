module uln_seg_lift
  import uln_pkg::*;
(
    input logic clk,
    input logic compare,
    input logic pick,
    input logic load,
    input logic [2:0] kb_sel,
    input logic [K_W-1:0] k_prime,
    output logic [ZC_W-1:0] zc,
    output logic [SET_W-1:0] set_idx,
    output logic [3:0] zc_a,
    output logic [2:0] zc_j
);

  import uln_code_rom_pkg::NUM_LIFT;
  import uln_code_rom_pkg::LIFT_ZC;
  import uln_code_rom_pkg::LIFT_SET;
  import uln_code_rom_pkg::LIFT_A;
  import uln_code_rom_pkg::LIFT_J;

  logic [NUM_LIFT-1:0] lift_ge;
  logic [NUM_LIFT-1:0] lift_first;
  logic [ZC_W-1:0] lift_zc;
  logic [SET_W-1:0] lift_set;
  logic [3:0] lift_a;
  logic [2:0] lift_j;

  // the table is in ascending order, so lift_ge is a thermometer code
  always_comb begin
    lift_zc  = '0;
    lift_set = '0;
    lift_a   = '0;
    lift_j   = '0;
    for (int i = 0; i < NUM_LIFT; i++) begin
      lift_zc |= lift_first[i] ? LIFT_ZC[i] : '0;
      lift_set |= lift_first[i] ? LIFT_SET[i] : '0;
      lift_a |= lift_first[i] ? LIFT_A[i] : '0;
      lift_j |= lift_first[i] ? LIFT_J[i] : '0;
    end
  end

  // Kb is 22 for BG1, and 10, 9, 8 or 6 for BG2 by the size of B
  always_ff @(posedge clk) begin
    if (compare) begin
      for (int i = 0; i < NUM_LIFT; i++) begin
        logic [K_W-1:0] threshold;
        unique case (kb_sel)
          3'd1: threshold = K_W'(10 * LIFT_ZC[i]);
          3'd2: threshold = K_W'(9 * LIFT_ZC[i]);
          3'd3: threshold = K_W'(8 * LIFT_ZC[i]);
          3'd4: threshold = K_W'(6 * LIFT_ZC[i]);
          default: threshold = K_W'(22 * LIFT_ZC[i]);
        endcase
        lift_ge[i] <= threshold >= k_prime;
      end
    end
    if (pick) begin
      lift_first <= lift_ge & ~{lift_ge[NUM_LIFT-2:0], 1'b0};
    end
    if (load) begin
      zc <= lift_zc;
      set_idx <= lift_set;
      zc_a <= lift_a;
      zc_j <= lift_j;
    end
  end

endmodule
