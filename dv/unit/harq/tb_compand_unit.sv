module tb_compand_unit;
  import uln_pkg::*;

  localparam int unsigned NUM_FORMATS = 3;
  localparam int unsigned PATTERNS = 1 << SOFT_W;
  localparam int unsigned REPORT_LIMIT = 20;

  logic [HARQ_FMT_W-1:0] expand_format;
  logic [SOFT_W-1:0] expand_code;
  logic signed [SOFT_W-1:0] expand_value;
  logic [HARQ_FMT_W-1:0] compress_format;
  logic signed [SOFT_W-1:0] compress_value;
  logic [SOFT_W-1:0] compress_code;

  int unsigned errors = 0;
  int unsigned checks = 0;
  bit expand_seen[NUM_FORMATS][PATTERNS];
  bit compress_seen[NUM_FORMATS][PATTERNS];

  uln_harq_expand u_expand (
      .format(expand_format),
      .code  (expand_code),
      .value (expand_value)
  );

  uln_harq_compress u_compress (
      .format(compress_format),
      .value (compress_value),
      .code  (compress_code)
  );

  function automatic int code_bits(int fmt);
    return (fmt == 1) ? 6 : (fmt == 2) ? 4 : SOFT_W;
  endfunction

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("%s", what);
    end
  endfunction

  task automatic check_expand(int fmt, int pattern, int want);
    int width;
    logic [SOFT_W-1:0] high;
    width = code_bits(fmt);
    expand_format = HARQ_FMT_W'(fmt);
    expand_code = SOFT_W'(pattern);
    #1;
    checks++;
    if (int'(expand_value) != want) begin
      report($sformatf(
             "expand format %0d code %0h: %0d, expected %0d", fmt, pattern, expand_value, want));
    end

    // every value of the ignored bits above the code
    for (int upper = 1; upper < (1 << (SOFT_W - width)); upper++) begin
      high = SOFT_W'(upper << width);
      expand_code = high | SOFT_W'(pattern);
      #1;
      checks++;
      if (int'(expand_value) != want) begin
        report($sformatf(
               "expand format %0d code %0h with high bits %0h: %0d, expected %0d",
               fmt,
               pattern,
               high,
               expand_value,
               want
               ));
      end
    end
    expand_seen[fmt][pattern] = 1'b1;
  endtask

  task automatic check_compress(int fmt, int value, int want);
    int width;
    width = code_bits(fmt);
    compress_format = HARQ_FMT_W'(fmt);
    compress_value = SOFT_W'(value);
    #1;
    checks++;
    if (width < SOFT_W && (compress_code >> width) != '0) begin
      report($sformatf(
             "compress format %0d value %0d: high code bits set in %0h", fmt, value, compress_code
             ));
    end
    if (compress_code != SOFT_W'(want)) begin
      report(
          $sformatf(
          "compress format %0d value %0d: code %0h, expected %0h", fmt, value, compress_code, want
          ));
    end
    compress_seen[fmt][value&(PATTERNS-1)] = 1'b1;
  endtask

  // every code but the unused pattern comes back unchanged through both converters
  task automatic check_round_trip(int fmt);
    int width;
    width = code_bits(fmt);
    for (int pattern = 0; pattern < (1 << width); pattern++) begin
      if (width < SOFT_W && pattern == (1 << (width - 1))) begin
        continue;
      end
      expand_format = HARQ_FMT_W'(fmt);
      expand_code   = SOFT_W'(pattern);
      #1;
      compress_format = HARQ_FMT_W'(fmt);
      compress_value  = expand_value;
      #1;
      checks++;
      if (compress_code != SOFT_W'(pattern)) begin
        report($sformatf(
               "format %0d code %0h reads as %0d and is written back as %0h",
               fmt,
               pattern,
               expand_value,
               compress_code
               ));
      end
    end
  endtask

  initial begin
    string path;
    string tag;
    string line;
    int fd;
    int fmt;
    int first;
    int second;
    bit finished;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL: no +cases file");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end

    // table from the model
    finished = 1'b0;
    while (!finished && $fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      if ($sscanf(line, "%s", tag) != 1) begin
        continue;
      end
      if (tag == "finish") begin
        finished = 1'b1;
      end else if ($sscanf(
              line, "%s %d %d %d", tag, fmt, first, second
          ) != 4 || fmt < 0 || fmt >= int'(NUM_FORMATS)) begin
        report($sformatf("unparsed line: %s", line));
      end else if (tag == "expand") begin
        check_expand(fmt, first, second);
      end else if (tag == "compress") begin
        check_compress(fmt, first, second);
      end else begin
        report($sformatf("unparsed line: %s", line));
      end
    end
    $fclose(fd);
    if (!finished) begin
      report("case file ends without finish");
    end

    // exhaustive coverage of codes and values
    for (int f = 0; f < int'(NUM_FORMATS); f++) begin
      int missing;
      missing = 0;
      for (int pattern = 0; pattern < (1 << code_bits(f)); pattern++) begin
        missing += int'(!expand_seen[f][pattern]);
      end
      for (int value = 0; value < int'(PATTERNS); value++) begin
        missing += int'(!compress_seen[f][value]);
      end
      if (missing != 0) begin
        report($sformatf("format %0d: %0d codes or values never checked", f, missing));
      end
      check_round_trip(f);
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
