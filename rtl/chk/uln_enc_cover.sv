`default_nettype none

module uln_enc_cover (
    input logic clk,
    input logic rst_n,
    input logic tb_crc_spill,
    input logic block_crc,
    input logic kill_read
);

  // TB CRC that no longer fits the last payload beat, and a CB CRC of a multi-block job
  c_tb_crc_spill :
  cover property (@(posedge clk) disable iff (!rst_n) tb_crc_spill);
  c_block_crc :
  cover property (@(posedge clk) disable iff (!rst_n) block_crc);

  // kill while the payload is read
  c_kill_payload_read :
  cover property (@(posedge clk) disable iff (!rst_n) kill_read);

endmodule

`default_nettype wire
