module datapath_cnu_bench
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter int unsigned SEED = 2,
    parameter int unsigned LAYERS = 300,
    parameter int unsigned DRAIN_COLUMNS = 3000
) (
    output logic done,
    output int unsigned errors
);

  // reference models update their state with blocking assignments and narrow int helpers
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned TAG_W = 8;
  localparam int unsigned RANK_W = $clog2(MAX_ROW_DEGREE);
  localparam int unsigned MIN_VARIANTS = (LANES > 64) ? 1 : 2;
  localparam int unsigned UPD_VARIANTS = (LANES > 64) ? 1 : 2;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam int APP_LIMIT = APP_MAX;
  localparam int MAG_LIMIT = CM_MAG_MAX;

  typedef logic [LANES-1:0][APP_W-1:0] app_column_t;
  typedef logic [LANES-1:0][CH_LLR_W-1:0] r_column_t;
  typedef logic [LANES-1:0][CM_MAG_W-1:0] mag_column_t;
  typedef logic [LANES-1:0][RANK_W-1:0] rank_column_t;

  typedef struct {
    int unsigned due;
    app_column_t q;
    logic [LANES-1:0] hd;
    logic [RANK_W-1:0] edge_rank;
    logic [TAG_W-1:0] tag;
  } q_expect_t;

  typedef struct {
    int unsigned due;
    mag_column_t min1;
    mag_column_t min2;
    rank_column_t idx;
    logic [LANES-1:0] parity;
    logic [TAG_W-1:0] tag;
  } res_expect_t;

  typedef struct {
    int unsigned due;
    app_column_t app;
    logic [LANES-1:0] r_sign;
    logic [LANES-1:0] hd;
    logic [TAG_W-1:0] tag;
  } upd_expect_t;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;
  int unsigned columns_issued = 0;
  int unsigned layers_issued = 0;
  int unsigned drains_issued = 0;
  int unsigned q_checked[MIN_VARIANTS];
  int unsigned res_checked[MIN_VARIANTS];
  int unsigned upd_checked[UPD_VARIANTS];

  bench_clock #(
      .LANES(LANES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  task automatic report(string what);
    bench_pkg::count_error(errors, REPORT_LIMIT, $sformatf(
                           "lanes %0d cycle %0d: %s", LANES, cycle, what));
  endtask

  // reference arithmetic from the numerics chapter
  function automatic int sat(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int sign_magnitude(logic [CH_LLR_W-1:0] word);
    int magnitude;
    magnitude = int'(word[CM_MAG_W-1:0]);
    return word[CM_MAG_W] ? -magnitude : magnitude;
  endfunction

  function automatic int absolute(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int minimum(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int positive_part(int value);
    return (value > 0) ? value : 0;
  endfunction

  // absorb side inputs
  logic min_valid = 1'b0;
  logic min_first = 1'b0;
  logic min_last = 1'b0;
  logic [RANK_W-1:0] min_edge = '0;
  app_column_t min_app;
  r_column_t min_r_old;
  logic [OFFSET_W-1:0] min_offset = '0;
  logic [TAG_W-1:0] min_tag = '0;

  for (genvar variant = 0; variant < MIN_VARIANTS; variant++) begin : g_min
    localparam int unsigned MIN_LATENCY = 2 + variant;
    localparam int unsigned RES_LATENCY = 2 + 2 * variant;

    logic q_valid;
    app_column_t q_data;
    logic [LANES-1:0] q_hd;
    logic [RANK_W-1:0] q_edge;
    logic [TAG_W-1:0] q_tag;
    logic res_valid;
    mag_column_t res_min1;
    mag_column_t res_min2;
    rank_column_t res_idx;
    logic [LANES-1:0] res_parity;
    logic [TAG_W-1:0] res_tag;

    q_expect_t q_expected[$];
    res_expect_t res_expected[$];
    int layer_mag[LANES][MAX_ROW_DEGREE];
    bit layer_sign[LANES][MAX_ROW_DEGREE];
    bit layer_rank[MAX_ROW_DEGREE];

    uln_cnu_min #(
        .LANES(LANES),
        .TAG_W(TAG_W),
        .MIN_LATENCY(MIN_LATENCY),
        .RES_LATENCY(RES_LATENCY)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(min_valid),
        .in_first(min_first),
        .in_last(min_last),
        .in_edge(min_edge),
        .in_app(min_app),
        .in_r_old(min_r_old),
        .in_offset(min_offset),
        .in_tag(min_tag),
        .q_valid(q_valid),
        .q_data(q_data),
        .q_hd(q_hd),
        .q_edge(q_edge),
        .q_tag(q_tag),
        .res_valid(res_valid),
        .res_min1(res_min1),
        .res_min2(res_min2),
        .res_idx(res_idx),
        .res_parity(res_parity),
        .res_tag(res_tag)
    );

    // reference for one column and, on the last column, the whole layer
    task automatic absorb_column();
      q_expect_t   q_item;
      res_expect_t res_item;
      q_item.due = cycle + MIN_LATENCY;
      q_item.edge_rank = min_edge;
      q_item.tag = min_tag;
      if (min_first) begin
        foreach (layer_rank[rank]) layer_rank[rank] = 1'b0;
      end
      layer_rank[min_edge] = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        int app;
        int q;
        app = int'($signed(min_app[lane]));
        q = sat(app - sign_magnitude(min_r_old[lane]), APP_LIMIT);
        q_item.q[lane] = APP_W'(q);
        q_item.hd[lane] = (app < 0);
        layer_mag[lane][min_edge] = minimum(absolute(q), MAG_LIMIT);
        layer_sign[lane][min_edge] = (q < 0);
      end
      q_expected.push_back(q_item);

      if (min_last) begin
        res_item.due = cycle + RES_LATENCY;
        res_item.tag = min_tag;
        for (int lane = 0; lane < LANES; lane++) begin
          int min1;
          int min2;
          int idx;
          bit parity;
          min1 = MAG_LIMIT + 1;
          idx = -1;
          parity = 1'b0;
          for (int rank = 0; rank < MAX_ROW_DEGREE; rank++) begin
            if (layer_rank[rank]) begin
              parity ^= layer_sign[lane][rank];
              if (layer_mag[lane][rank] < min1) begin
                min1 = layer_mag[lane][rank];
                idx  = rank;
              end
            end
          end
          min2 = MAG_LIMIT + 1;
          for (int rank = 0; rank < MAX_ROW_DEGREE; rank++) begin
            if (layer_rank[rank] && rank != idx) begin
              min2 = minimum(min2, layer_mag[lane][rank]);
            end
          end
          res_item.min1[lane] = CM_MAG_W'(positive_part(min1 - int'(min_offset)));
          res_item.min2[lane] = CM_MAG_W'(positive_part(min2 - int'(min_offset)));
          res_item.idx[lane] = RANK_W'(idx);
          res_item.parity[lane] = parity;
        end
        res_expected.push_back(res_item);
      end
    endtask

    always @(posedge clk) begin
      if (rst_n) begin
        if (q_expected.size() > 0 && q_expected[0].due == cycle) begin
          if (q_valid !== 1'b1) begin
            report($sformatf("min %0d: q missing", variant));
          end else if (q_data !== q_expected[0].q || q_hd !== q_expected[0].hd
              || q_edge !== q_expected[0].edge_rank || q_tag !== q_expected[0].tag) begin
            report($sformatf(
                   "min %0d: tag %0d q %h expected %h hd %h expected %h",
                   variant,
                   q_tag,
                   q_data,
                   q_expected[0].q,
                   q_hd,
                   q_expected[0].hd
                   ));
          end
          void'(q_expected.pop_front());
          q_checked[variant]++;
        end else if (q_valid !== 1'b0) begin
          report($sformatf("min %0d: unexpected q", variant));
        end

        if (res_expected.size() > 0 && res_expected[0].due == cycle) begin
          if (res_valid !== 1'b1) begin
            report($sformatf("min %0d: result missing", variant));
          end else if (res_min1 !== res_expected[0].min1 || res_min2 !== res_expected[0].min2
              || res_idx !== res_expected[0].idx || res_parity !== res_expected[0].parity
              || res_tag !== res_expected[0].tag) begin
            report($sformatf(
                   "min %0d: tag %0d min1 %h/%h min2 %h/%h idx %h/%h parity %h/%h",
                   variant,
                   res_tag,
                   res_min1,
                   res_expected[0].min1,
                   res_min2,
                   res_expected[0].min2,
                   res_idx,
                   res_expected[0].idx,
                   res_parity,
                   res_expected[0].parity
                   ));
          end
          void'(res_expected.pop_front());
          res_checked[variant]++;
        end else if (res_valid !== 1'b0) begin
          report($sformatf("min %0d: unexpected result", variant));
        end

        if (min_valid) begin
          absorb_column();
        end
      end
    end
  end

  // drain side inputs
  logic upd_valid = 1'b0;
  app_column_t upd_q;
  logic [RANK_W-1:0] upd_edge = '0;
  mag_column_t upd_min1;
  mag_column_t upd_min2;
  rank_column_t upd_idx;
  logic [LANES-1:0] upd_parity;
  logic [TAG_W-1:0] upd_tag = '0;

  for (genvar variant = 0; variant < UPD_VARIANTS; variant++) begin : g_upd
    localparam int unsigned UPD_LATENCY = 2 + variant;

    logic out_valid;
    app_column_t out_app;
    logic [LANES-1:0] out_r_sign;
    logic [LANES-1:0] out_hd;
    logic [TAG_W-1:0] out_tag;
    upd_expect_t expected[$];

    uln_cnu_upd #(
        .LANES(LANES),
        .TAG_W(TAG_W),
        .UPD_LATENCY(UPD_LATENCY)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(upd_valid),
        .in_q(upd_q),
        .in_edge(upd_edge),
        .in_min1(upd_min1),
        .in_min2(upd_min2),
        .in_idx(upd_idx),
        .in_parity(upd_parity),
        .in_tag(upd_tag),
        .early_valid(),
        .early_tag(),
        .out_valid(out_valid),
        .out_app(out_app),
        .out_r_sign(out_r_sign),
        .out_hd(out_hd),
        .out_tag(out_tag)
    );

    task automatic drain_column();
      upd_expect_t item;
      item.due = cycle + UPD_LATENCY;
      item.tag = upd_tag;
      for (int lane = 0; lane < LANES; lane++) begin
        int q;
        int magnitude;
        bit sign;
        int app;
        q = int'($signed(upd_q[lane]));
        magnitude = (upd_edge == upd_idx[lane]) ? int'(upd_min2[lane]) : int'(upd_min1[lane]);
        sign = upd_parity[lane] ^ (q < 0);
        app = sat(q + (sign ? -magnitude : magnitude), APP_LIMIT);
        item.app[lane] = APP_W'(app);
        item.r_sign[lane] = sign;
        item.hd[lane] = (app < 0);
      end
      expected.push_back(item);
    endtask

    always @(posedge clk) begin
      if (rst_n) begin
        if (expected.size() > 0 && expected[0].due == cycle) begin
          if (out_valid !== 1'b1) begin
            report($sformatf("upd %0d: output missing", variant));
          end else if (out_app !== expected[0].app || out_r_sign !== expected[0].r_sign
              || out_hd !== expected[0].hd || out_tag !== expected[0].tag) begin
            report($sformatf(
                   "upd %0d: tag %0d app %h expected %h sign %h expected %h",
                   variant,
                   out_tag,
                   out_app,
                   expected[0].app,
                   out_r_sign,
                   expected[0].r_sign
                   ));
          end
          void'(expected.pop_front());
          upd_checked[variant]++;
        end else if (out_valid !== 1'b0) begin
          report($sformatf("upd %0d: unexpected output", variant));
        end
        if (upd_valid) begin
          drain_column();
        end
      end
    end
  end

  // stimulus helpers
  typedef enum int {
    DATA_UNIFORM,
    DATA_CORNER,
    DATA_TIES,
    DATA_FIRST_SWEEP,
    DATA_LARGE,
    DATA_KINDS
  } data_kind_e;

  int app_corners[$] = '{255, -255, 254, -254, 0, 1, -1, 31, -31, 32, -32, 224, -224};
  int r_corners  [$] = '{31, -31, 0, 1, -1, 30, -30};

  function automatic logic [CH_LLR_W-1:0] encode_r(int value, bit negative_zero);
    logic [CH_LLR_W-1:0] word;
    word[CM_MAG_W-1:0] = CM_MAG_W'(absolute(value));
    word[CM_MAG_W] = (value < 0) || (value == 0 && negative_zero);
    return word;
  endfunction

  function automatic int random_int(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int unsigned gap_length();
    return ($urandom_range(3) == 0) ? $urandom_range(3, 1) : 0;
  endfunction

  task automatic absorb_gap();
    repeat (gap_length()) begin
      @(posedge clk);
      min_valid <= 1'b0;
    end
  endtask

  task automatic drain_gap();
    repeat (gap_length()) begin
      @(posedge clk);
      upd_valid <= 1'b0;
    end
  endtask

  task automatic send_column(bit first, bit last, int rank, app_column_t app, r_column_t r_old,
                             int offset);
    @(posedge clk);
    min_valid <= 1'b1;
    min_first <= first;
    min_last <= last;
    min_edge <= RANK_W'(rank);
    min_app <= app;
    min_r_old <= r_old;
    min_offset <= OFFSET_W'(offset);
    min_tag <= TAG_W'(columns_issued);
    columns_issued++;
  endtask

  task automatic send_layer(int degree, int offset, data_kind_e kind);
    int order[MAX_ROW_DEGREE];
    int tie_value;
    for (int rank = 0; rank < degree; rank++) begin
      order[rank] = rank;
    end
    for (int rank = degree - 1; rank > 0; rank--) begin
      int other;
      int keep;
      other = random_int(0, rank);
      keep = order[rank];
      order[rank] = order[other];
      order[other] = keep;
    end
    tie_value = random_int(0, 40);

    for (int column = 0; column < degree; column++) begin
      app_column_t app;
      r_column_t   r_old;
      for (int lane = 0; lane < LANES; lane++) begin
        int app_value;
        int r_value;
        case (kind)
          DATA_CORNER: begin
            app_value = app_corners[$urandom_range(app_corners.size()-1)];
            r_value   = r_corners[$urandom_range(r_corners.size()-1)];
          end
          DATA_TIES: begin
            app_value = ($urandom_range(1) != 0) ? tie_value : random_int(-4, 4);
            if ($urandom_range(1) != 0) app_value = -app_value;
            r_value = random_int(-1, 1);
          end
          DATA_FIRST_SWEEP: begin
            app_value = random_int(-APP_LIMIT, APP_LIMIT);
            r_value   = 0;
          end
          DATA_LARGE: begin
            app_value = random_int(64, APP_LIMIT);
            if ($urandom_range(1) != 0) app_value = -app_value;
            r_value = random_int(-MAG_LIMIT, MAG_LIMIT);
          end
          default: begin
            app_value = random_int(-APP_LIMIT, APP_LIMIT);
            r_value   = random_int(-MAG_LIMIT, MAG_LIMIT);
          end
        endcase
        app[lane]   = APP_W'(app_value);
        r_old[lane] = encode_r(r_value, $urandom_range(1) != 0);
      end
      send_column(column == 0, column == degree - 1, order[column], app, r_old, offset);
      if (column != degree - 1) begin
        absorb_gap();
      end
    end
    layers_issued++;
  endtask

  task automatic send_drain(int rank, app_column_t q, mag_column_t min1, mag_column_t min2,
                            rank_column_t idx, logic [LANES-1:0] parity);
    @(posedge clk);
    upd_valid <= 1'b1;
    upd_q <= q;
    upd_edge <= RANK_W'(rank);
    upd_min1 <= min1;
    upd_min2 <= min2;
    upd_idx <= idx;
    upd_parity <= parity;
    upd_tag <= TAG_W'(drains_issued);
    drains_issued++;
  endtask

  task automatic random_drain();
    int rank;
    app_column_t q;
    mag_column_t min1;
    mag_column_t min2;
    rank_column_t idx;
    logic [LANES-1:0] parity;
    rank = random_int(0, MAX_ROW_DEGREE - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      int low;
      int high;
      int q_value;
      case ($urandom_range(
          5
      ))
        0: q_value = ($urandom_range(1) != 0) ? APP_LIMIT : -APP_LIMIT;
        1: q_value = random_int(-40, 40);
        2:
        q_value = ($urandom_range(1) != 0) ? random_int(224, APP_LIMIT) :
            -random_int(224, APP_LIMIT);
        default: q_value = random_int(-APP_LIMIT, APP_LIMIT);
      endcase
      low  = ($urandom_range(3) == 0) ? MAG_LIMIT : random_int(0, MAG_LIMIT);
      high = ($urandom_range(3) == 0) ? MAG_LIMIT : random_int(0, MAG_LIMIT);
      if (low > high) begin
        int keep;
        keep = low;
        low  = high;
        high = keep;
      end
      q[lane] = APP_W'(q_value);
      min1[lane] = CM_MAG_W'(low);
      min2[lane] = CM_MAG_W'(high);
      idx[lane] = ($urandom_range(2) == 0) ? RANK_W'(rank) :
          RANK_W'(random_int(0, MAX_ROW_DEGREE - 1));
      parity[lane] = 1'($urandom);
    end
    send_drain(rank, q, min1, min2, idx, parity);
    drain_gap();
  endtask

  // worked example of the numerics chapter
  localparam int EXAMPLE_OFFSET = 2;
  int example_q  [3] = '{40, -3, 5};
  int example_r  [3] = '{-1, 3, -1};
  int example_app[3] = '{39, 0, 4};

  task automatic send_example();
    for (int column = 0; column < 3; column++) begin
      app_column_t app;
      r_column_t   r_old;
      for (int lane = 0; lane < LANES; lane++) begin
        app[lane]   = APP_W'(example_q[column]);
        r_old[lane] = '0;
      end
      send_column(column == 0, column == 2, column, app, r_old, EXAMPLE_OFFSET);
    end
    @(posedge clk);
    min_valid <= 1'b0;
  endtask

  task automatic check_example();
    app_column_t q;
    mag_column_t min1;
    mag_column_t min2;
    rank_column_t idx;
    logic [LANES-1:0] parity;

    while (g_min[0].res_valid !== 1'b1) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      if (g_min[0].res_min1[lane] != 1 || g_min[0].res_min2[lane] != 3
          || g_min[0].res_idx[lane] != 1 || g_min[0].res_parity[lane] != 1'b1) begin
        report("worked example: minima differ from the numerics chapter");
        break;
      end
    end
    min1 = g_min[0].res_min1;
    min2 = g_min[0].res_min2;
    idx = g_min[0].res_idx;
    parity = g_min[0].res_parity;

    for (int column = 0; column < 3; column++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        q[lane] = APP_W'(example_q[column]);
      end
      send_drain(column, q, min1, min2, idx, parity);
    end
    @(posedge clk);
    upd_valid <= 1'b0;

    for (int column = 0; column < 3; column++) begin
      while (g_upd[0].out_valid !== 1'b1) @(posedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'($signed(
                g_upd[0].out_app[lane]
            )) != example_app[column] || g_upd[0].out_r_sign[lane] != (example_r[column] < 0)) begin
          report($sformatf("worked example: edge %0d differs from the numerics chapter", column));
          break;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic absorb_stream();
    for (int layer = 0; layer < LAYERS; layer++) begin
      int degree;
      int offset;
      data_kind_e kind;
      case (layer)
        0: degree = 3;
        1: degree = MAX_ROW_DEGREE;
        default: degree = random_int(3, MAX_ROW_DEGREE);
      endcase
      case ($urandom_range(
          3
      ))
        0: offset = 0;
        1: offset = CM_MAG_MAX;
        default: offset = random_int(0, CM_MAG_MAX);
      endcase
      kind = data_kind_e'(layer % int'(DATA_KINDS));
      send_layer(degree, offset, kind);
      if ($urandom_range(1) == 0) begin
        absorb_gap();
      end
    end
    @(posedge clk);
    min_valid <= 1'b0;
  endtask

  task automatic drain_stream();
    for (int column = 0; column < DRAIN_COLUMNS; column++) begin
      random_drain();
    end
    @(posedge clk);
    upd_valid <= 1'b0;
  endtask

  initial begin
    process::self().srandom(SEED);
    done   = 1'b0;
    errors = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      min_app[lane] = '0;
      min_r_old[lane] = '0;
      upd_q[lane] = '0;
      upd_min1[lane] = '0;
      upd_min2[lane] = '0;
      upd_idx[lane] = '0;
    end
    upd_parity = '0;
    foreach (q_checked[variant]) q_checked[variant] = 0;
    foreach (res_checked[variant]) res_checked[variant] = 0;
    foreach (upd_checked[variant]) upd_checked[variant] = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    fork
      send_example();
      check_example();
    join

    fork
      absorb_stream();
      drain_stream();
    join
    repeat (12) @(posedge clk);

    foreach (q_checked[variant]) begin
      if (q_checked[variant] != columns_issued || res_checked[variant] != layers_issued + 1) begin
        report($sformatf(
               "min %0d checked %0d columns and %0d layers of %0d and %0d",
               variant,
               q_checked[variant],
               res_checked[variant],
               columns_issued,
               layers_issued + 1
               ));
      end
    end
    foreach (upd_checked[variant]) begin
      if (upd_checked[variant] != drains_issued) begin
        report($sformatf(
               "upd %0d checked %0d of %0d columns", variant, upd_checked[variant], drains_issued));
      end
    end
    $display("cnu lanes %0d: %0d layers, %0d absorbed and %0d drained columns", LANES,
             layers_issued + 1, columns_issued, drains_issued);
    done = 1'b1;
  end

endmodule
