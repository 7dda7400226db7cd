`default_nettype none

module chan_mem_cores
  import uln_pkg::*;
  import chan_mem_ref_pkg::*;
#(
    parameter  int unsigned LANES  = 32,
    localparam int unsigned FILL_W = fill_width(LANES)
) (
    input logic clk,
    input logic rst_n,

    // load ports, each fanned out to both cores
    input logic port_core[PORTS],
    input logic port_rd_en[PORTS],
    input logic port_rd_bank[PORTS],
    input logic [COL_W-1:0] port_rd_col[PORTS],
    input logic port_wr_en[PORTS],
    input logic port_wr_bank[PORTS],
    input logic [COL_W-1:0] port_wr_col[PORTS],
    input logic [LANES-1:0][SOFT_W-1:0] port_wr_data[PORTS],
    output logic [LANES-1:0][SOFT_W-1:0] fill_rd_data[CORES],
    output logic [LANES-1:0][SOFT_W-1:0] comb_rd_data[CORES],

    // decoder read port of each core
    input logic dec_rd_en[CORES],
    input logic dec_rd_take[CORES],
    input logic dec_rd_bank[CORES],
    input logic [COL_W-1:0] dec_rd_col[CORES],
    input logic dec_rd_written[CORES],
    input logic [FILL_W-1:0] dec_rd_lo[CORES],
    input logic [FILL_W-1:0] dec_rd_hi[CORES],
    output logic [LANES-1:0][SOFT_W-1:0] dec_rd_data[CORES]
);

  for (genvar core = 0; core < CORES; core++) begin : g_core
    uln_chan_fill_if #(.LANES(LANES)) load[PORTS] ();

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign load[port].core = port_core[port];
      assign load[port].rd_en = port_rd_en[port];
      assign load[port].rd_bank = port_rd_bank[port];
      assign load[port].rd_col = port_rd_col[port];
      assign load[port].wr_en = port_wr_en[port];
      assign load[port].wr_bank = port_wr_bank[port];
      assign load[port].wr_col = port_wr_col[port];
      assign load[port].wr_data = port_wr_data[port];
    end

    assign fill_rd_data[core] = load[FILL].rd_data;
    assign comb_rd_data[core] = load[COMB].rd_data;

    uln_chan_mem #(
        .LANES(LANES),
        .CHAN_LATENCY(chan_latency(core))
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(1'(core)),
        .fill(load[FILL].mem),
        .comb(load[COMB].mem),
        .rd_en(dec_rd_en[core]),
        .rd_take(dec_rd_take[core]),
        .rd_bank(dec_rd_bank[core]),
        .rd_col(dec_rd_col[core]),
        .rd_written(dec_rd_written[core]),
        .rd_lo(dec_rd_lo[core]),
        .rd_hi(dec_rd_hi[core]),
        .rd_data(dec_rd_data[core])
    );
  end

endmodule

`default_nettype wire
