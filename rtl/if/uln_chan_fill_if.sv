interface uln_chan_fill_if #(
    parameter int unsigned LANES = 384
);
  import uln_pkg::*;

  // read-modify-write access to the bank being loaded, read data one cycle after rd_en
  // core selects the decoder core and stays stable while a read is outstanding
  logic core;
  logic rd_en;
  logic rd_bank;
  logic [COL_W-1:0] rd_col;
  logic [LANES-1:0][SOFT_W-1:0] rd_data;
  logic wr_en;
  logic wr_bank;
  logic [COL_W-1:0] wr_col;
  logic [LANES-1:0][SOFT_W-1:0] wr_data;

  modport path(
      output core,
      output rd_en,
      output rd_bank,
      output rd_col,
      input rd_data,
      output wr_en,
      output wr_bank,
      output wr_col,
      output wr_data
  );

  modport mem(
      input core,
      input rd_en,
      input rd_bank,
      input rd_col,
      output rd_data,
      input wr_en,
      input wr_bank,
      input wr_col,
      input wr_data
  );

  modport monitor(
      input core,
      input rd_en,
      input rd_bank,
      input rd_col,
      input rd_data,
      input wr_en,
      input wr_bank,
      input wr_col,
      input wr_data
  );
endinterface
