module uln_enc_out_cover (
    input logic clk,
    input logic rst_n,
    input logic kill_write
);

  // kill while coded bits are written
  c_kill_coded_write :
  cover property (@(posedge clk) disable iff (!rst_n) kill_write);

endmodule
