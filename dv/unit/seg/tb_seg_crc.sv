module tb_seg_crc;

  localparam int DATA_W = 256;
  localparam int BYTES = DATA_W / 8;
  localparam int MESSAGES = 400;
  localparam int MAX_BYTES = 300;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog");
      $fatal(1);
    end
  end

  logic in_valid;
  logic in_start;
  logic in_last;
  logic [$clog2(BYTES+1)-1:0] in_bytes;
  logic [DATA_W-1:0] in_data;
  logic done24;
  logic done16;
  logic [23:0] crc24;
  logic [15:0] crc16;

  uln_crc #(
      .WIDTH (24),
      .POLY  (24'h864CFB),
      .DATA_W(DATA_W)
  ) u_crc24 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_last(in_last),
      .in_bytes(in_bytes),
      .in_data(in_data),
      .out_valid(done24),
      .crc(crc24)
  );

  uln_crc #(
      .WIDTH (16),
      .POLY  (16'h1021),
      .DATA_W(DATA_W)
  ) u_crc16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_last(in_last),
      .in_bytes(in_bytes),
      .in_data(in_data),
      .out_valid(done16),
      .crc(crc16)
  );

  // bit-serial reference, most significant bit of each byte first
  function automatic logic [23:0] serial_crc(input byte unsigned message[$], input int width,
                                             input logic [23:0] poly);
    logic [23:0] register;
    logic [23:0] mask;
    register = '0;
    mask = (24'h1 << width) - 1;
    foreach (message[i]) begin
      for (int b = 7; b >= 0; b--) begin
        logic feedback;
        feedback = register[width-1] ^ message[i][b];
        register = (register << 1) & mask;
        if (feedback) begin
          register = register ^ poly;
        end
      end
    end
    return register;
  endfunction

  logic [23:0] expect24[$];
  logic [15:0] expect16[$];
  int errors = 0;
  int checked = 0;

  always @(posedge clk) begin
    if (done24 != done16) begin
      $display("the two widths finished apart");
      errors++;
    end
    if (done24) begin
      logic [23:0] want24;
      logic [15:0] want16;
      want24 = expect24.pop_front();
      want16 = expect16.pop_front();
      if (crc24 !== want24 || crc16 !== want16) begin
        $display("message %0d: %06x %04x, expected %06x %04x", checked, crc24, crc16, want24,
                 want16);
        errors++;
      end
      checked++;
    end
  end

  initial begin
    int seed;
    seed = 11;
    in_valid = 1'b0;
    in_start = 1'b0;
    in_last = 1'b0;
    in_bytes = '0;
    in_data = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int m = 0; m < MESSAGES; m++) begin
      automatic byte unsigned message[$];
      automatic int length;
      // lengths around whole chunks first, then random
      if (m < 8) begin
        length = (m % 2 == 0) ? BYTES * (m / 2 + 1) : BYTES * (m / 2 + 1) + 1;
      end else begin
        length = 1 + int'($urandom(seed + m) % MAX_BYTES);
      end
      for (int i = 0; i < length; i++) begin
        message.push_back(8'($urandom(seed * 31 + m * 1000 + i)));
      end
      expect24.push_back(serial_crc(message, 24, 24'h864CFB));
      expect16.push_back(16'(serial_crc(message, 16, 24'h001021)));
      for (int position = 0; position < length; position += BYTES) begin
        automatic int count;
        count = (length - position < BYTES) ? length - position : BYTES;
        @(negedge clk);
        in_valid = 1'b1;
        in_start = (position == 0);
        in_last  = (position + BYTES >= length);
        in_bytes = ($clog2(BYTES + 1))'(count);
        in_data  = '0;
        for (int i = 0; i < count; i++) begin
          in_data[DATA_W-1-8*i-:8] = message[position+i];
        end
        if ($urandom(seed + m + position) % 4 == 0) begin
          @(negedge clk);
          in_valid = 1'b0;
        end
      end
      @(negedge clk);
      in_valid = 1'b0;
    end
    repeat (40) @(posedge clk);
    if (checked != MESSAGES) begin
      $display("FAIL: %0d of %0d results came out", checked, MESSAGES);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL: %0d mismatches", errors);
      $fatal(1);
    end
    $display("%0d messages of up to %0d bytes", checked, MAX_BYTES);
    $display("PASS");
    $finish;
  end

endmodule
