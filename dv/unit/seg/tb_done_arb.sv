module tb_done_arb;
  import uln_pkg::*;

  localparam int RESULTS = 400;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int DEC = 0;
  localparam int ENC = 1;
  localparam int DIRECTED_STEPS = 8;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    uln_job_result_t   result;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  uln_job_done_if dec ();
  uln_job_done_if enc ();
  uln_job_done_if done ();

  uln_done_arb u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .dec  (dec),
      .enc  (enc),
      .done (done)
  );

  // results each source will hand over, and where each stands
  item_t sent[2][$];
  int next_item[2];
  int taken_item[2];
  int source_rate[2];
  int sink_rate;
  int step;
  logic directed;
  logic [1:0] src_valid;
  logic [1:0] src_ready;
  item_t src_item[2];

  assign dec.valid  = src_valid[DEC];
  assign dec.slot   = src_item[DEC].slot;
  assign dec.result = src_item[DEC].result;
  assign enc.valid  = src_valid[ENC];
  assign enc.slot   = src_item[ENC].slot;
  assign enc.result = src_item[ENC].result;
  assign src_ready  = {enc.ready, dec.ready};

  function automatic item_t random_item();
    item_t item;
    item.slot   = SLOT_W'($urandom);
    item.result = $bits(uln_job_result_t)'({$urandom, $urandom, $urandom});
    return item;
  endfunction

  // Directed steps first: an encode result is shown alone, a decode result arrives in the next
  // cycle, and the sink holds ready low for two more cycles. Random rates follow, with the sink
  // slowest. Sources hold each result until it is taken.
  assign directed = (step < DIRECTED_STEPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= 0;
      src_valid <= '0;
      next_item <= '{0, 0};
      done.ready <= 1'b0;
    end else begin
      step <= step + 1;
      for (int source = 0; source < 2; source++) begin
        logic offer;
        logic start;
        offer = src_valid[source] && !src_ready[source];
        if (directed) begin
          start = (step == ((source == ENC) ? 0 : 1));
        end else begin
          start = ($urandom_range(99) < source_rate[source]);
        end
        if (!offer && start && (next_item[source] < RESULTS)) begin
          offer = 1'b1;
          src_item[source]  <= sent[source][next_item[source]];
          next_item[source] <= next_item[source] + 1;
        end
        src_valid[source] <= offer;
      end
      if (directed) begin
        done.ready <= (step >= 3);
      end else begin
        done.ready <= ($urandom_range(99) < sink_rate);
      end
    end
  end

  // every taken result is the oldest one of exactly one source, and a shown result holds
  logic shown;
  item_t shown_item;
  int passed_over[2];
  int first_grant;
  logic unfair;

  always @(posedge clk) begin
    if (rst_n) begin
      item_t out;
      int popped;
      out = '{slot: done.slot, result: done.result};
      if (shown && !(done.valid && (out == shown_item))) begin
        $display("FAIL: cycle %0d shown result %h changed to %h (valid %b) before it was taken",
                 cycle, shown_item, out, done.valid);
        errors++;
      end
      if (done.valid != (dec.valid || enc.valid)) begin
        $display("FAIL: cycle %0d done valid %b with sources %b %b", cycle, done.valid, dec.valid,
                 enc.valid);
        errors++;
      end
      popped = -1;
      for (int source = 0; source < 2; source++) begin
        if (src_valid[source] && src_ready[source]) begin
          if (popped >= 0) begin
            $display("FAIL: cycle %0d both sources taken", cycle);
            errors++;
          end
          popped = source;
        end
      end
      if (done.valid && done.ready) begin
        if (popped < 0) begin
          $display("FAIL: cycle %0d result taken from no source", cycle);
          errors++;
        end else begin
          if (out != sent[popped][taken_item[popped]]) begin
            $display("FAIL: cycle %0d source %0d result %0d is %h, expected %h", cycle, popped,
                     taken_item[popped], out, sent[popped][taken_item[popped]]);
            errors++;
          end
          taken_item[popped]++;
          if (first_grant < 0) begin
            first_grant = popped;
          end
          passed_over[popped] = 0;
          if (src_valid[1-popped]) begin
            passed_over[1-popped]++;
          end
          if (passed_over[1-popped] > 1) begin
            unfair = 1'b1;
          end
        end
      end else if (popped >= 0) begin
        $display("FAIL: cycle %0d source %0d taken without a taken result", cycle, popped);
        errors++;
      end
      shown <= done.valid && !done.ready;
      shown_item <= out;
    end else begin
      shown <= 1'b0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog, taken %0d and %0d of %0d", taken_item[DEC], taken_item[ENC],
               RESULTS);
      $fatal(1);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int source = 0; source < 2; source++) begin
      taken_item[source] = 0;
      for (int i = 0; i < RESULTS; i++) begin
        sent[source].push_back(random_item());
      end
    end
    passed_over = '{0, 0};
    first_grant = -1;
    unfair = 1'b0;
    source_rate[DEC] = 60;
    source_rate[ENC] = 40;
    sink_rate = 30;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // the encode result was shown first, so it is taken first
    wait (step == DIRECTED_STEPS);
    if ((first_grant != ENC) || (taken_item[ENC] != 1) || (taken_item[DEC] != 1)) begin
      $display("FAIL: directed case took %0d encode and %0d decode results, first from %0d",
               taken_item[ENC], taken_item[DEC], first_grant);
      errors++;
    end

    wait ((taken_item[DEC] == RESULTS) && (taken_item[ENC] == RESULTS));
    repeat (5) @(posedge clk);

    // neither source waits through two grants to the other
    if (unfair) begin
      $display("FAIL: a waiting source was passed over twice");
      errors++;
    end
    if (errors == 0) begin
      $display("results taken: %0d decode, %0d encode, in %0d cycles", taken_item[DEC],
               taken_item[ENC], cycle);
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
