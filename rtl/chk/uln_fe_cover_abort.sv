`default_nettype none

module uln_fe_cover_abort
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort_decide,
    input logic abort_kill,
    input logic abort_refuse_slot,
    input logic abort_posted,
    input logic [PENDING_ABORTS-1:0] abort_duplicate,
    input logic [PENDING_ABORTS-1:0] abort_free_entry,
    input logic [PENDING_ABORTS-1:0] pending_valid,
    input logic [MAX_JOB_SLOTS-1:0] abort_over_bus_kill
);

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

  // a bus kill that landed during the decision, overruled by it
  c_abort_over_bus_kill :
  cover property (@(posedge clk) disable iff (!rst_n) abort_decide && abort_over_bus_kill != '0);

endmodule

`default_nettype wire
