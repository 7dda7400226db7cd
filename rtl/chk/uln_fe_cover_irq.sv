`default_nettype none

module uln_fe_cover_irq (
    input logic clk,
    input logic rst_n,
    input logic completion,
    input logic count_hit,
    input logic timer_hit,
    input logic [31:0] coal_timer
);

  // interrupt causes
  c_irq_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      !completion && count_hit && !timer_hit && coal_timer == '0);
  c_irq_count_before_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      !completion && count_hit && !timer_hit && coal_timer != '0);
  c_irq_timer :
  cover property (@(posedge clk) disable iff (!rst_n) !completion && timer_hit && !count_hit);

endmodule

`default_nettype wire
