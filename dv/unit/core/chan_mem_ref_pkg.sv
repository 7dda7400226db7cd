`default_nettype none

package chan_mem_ref_pkg;
  import uln_pkg::*;

  // the int arguments carry narrow values
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned CORES = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned PORTS = 2;
  localparam int unsigned FILL = 0;
  localparam int unsigned COMB = 1;
  localparam logic [SOFT_W-1:0] FILLER_VALUE = SOFT_W'(SOFT_MAX);

  // width of the decoder filler bounds, which run up to LANES inclusive
  function automatic int unsigned fill_width(int unsigned lanes);
    return $clog2(lanes + 1);
  endfunction

  // decoder read latency of each core in the benches
  function automatic int unsigned chan_latency(int unsigned core);
    return 2 + core;
  endfunction

  function automatic string port_name(int unsigned port);
    return (port == FILL) ? "fill" : "combine";
  endfunction

  // Two banks per core behind two load ports and each core's decoder read. A read taken at an edge
  // sees the column as it was before the writes of that edge, so the bench calls the checks of
  // the returns first, then the reads, then the writes.
  /* verilator lint_off DECLFILENAME */
  class chan_mem_ref #(
      parameter int unsigned LANES = 32
  );
    typedef logic [LANES-1:0][SOFT_W-1:0] column_t;
    typedef logic [LANES-1:0] lane_mask_t;

    typedef struct {
      int unsigned due;
      column_t data;
      lane_mask_t checked;
    } decoder_expect_t;

    column_t bank_model[CORES][BANKS][MAX_COLS];
    bit known[CORES][BANKS][MAX_COLS];

    // load-port reads taken at the last edge
    bit load_pending[PORTS][CORES];
    bit load_check[PORTS][CORES];
    int unsigned load_col[PORTS][CORES];
    column_t load_expected[PORTS][CORES];
    decoder_expect_t decoder_expected[CORES][$];
    column_t decoder_word[CORES];

    // counters
    int unsigned load_reads[PORTS];
    int unsigned load_writes[PORTS];
    int unsigned load_checked[PORTS];
    int unsigned idle_checked;
    int unsigned decoder_reads[CORES];
    int unsigned decoder_checked[CORES];
    int unsigned decoder_lanes_checked;
    int unsigned decoder_dropped[CORES];
    int unsigned decoder_holds_checked;

    function new();
      for (int port = 0; port < PORTS; port++) begin
        load_reads[port]   = 0;
        load_writes[port]  = 0;
        load_checked[port] = 0;
      end
      for (int core = 0; core < CORES; core++) begin
        decoder_reads[core]   = 0;
        decoder_checked[core] = 0;
        decoder_dropped[core] = 0;
      end
      idle_checked = 0;
      decoder_lanes_checked = 0;
      decoder_holds_checked = 0;
      reset();
    endfunction

    // bank contents after a reset are not specified
    function void reset();
      for (int core = 0; core < CORES; core++) begin
        for (int port = 0; port < PORTS; port++) begin
          load_pending[port][core] = 1'b0;
        end
        for (int bank = 0; bank < BANKS; bank++) begin
          for (int col = 0; col < MAX_COLS; col++) begin
            known[core][bank][col] = 1'b0;
          end
        end
        decoder_expected[core].delete();
      end
    endfunction

    // first lane that differs, printed through 8-bit signed copies
    static function string lane_difference(column_t got, column_t want, lane_mask_t mask);
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [SOFT_W-1:0] got_lane;
        logic signed [SOFT_W-1:0] want_lane;
        got_lane  = got[lane];
        want_lane = want[lane];
        if (mask[lane] && got_lane !== want_lane) begin
          return $sformatf("lane %0d is %0d, expected %0d", lane, got_lane, want_lane);
        end
      end
      return "no lane differs";
    endfunction

    // load-port return of a core, an empty string when it is right
    function string check_load(int unsigned port, int unsigned core, column_t got);
      if (!load_pending[port][core]) begin
        idle_checked++;
        if (got !== '0) begin
          return $sformatf("core %0d %s read data not zero without a read addressed to it", core,
                           port_name(port));
        end
      end else if (load_check[port][core]) begin
        load_checked[port]++;
        if (got !== load_expected[port][core]) begin
          return $sformatf(
              "core %0d %s read of column %0d: %s",
              core,
              port_name(
                  port
              ),
              load_col[port][core],
              lane_difference(
                  got, load_expected[port][core], '1
              )
          );
        end
      end
      return "";
    endfunction

    // The decoder word is not checked in reset but is taken as the word the output must hold
    // afterwards, because the output registers have no reset.
    function void reset_decoder_word(int unsigned core, column_t got);
      decoder_word[core] = got;
    endfunction

    // decoder return of a core, checked when a read is due at this edge and held otherwise
    function string check_decoder(int unsigned core, int unsigned now, column_t got);
      decoder_expect_t item;
      column_t held;
      held = decoder_word[core];
      decoder_word[core] = got;
      if (decoder_expected[core].size() == 0 || decoder_expected[core][0].due != now) begin
        decoder_holds_checked++;
        if (got !== held) begin
          return $sformatf(
              "core %0d decoder word changed without a taken read: %s",
              core,
              lane_difference(
                  got, held, '1
              )
          );
        end
        return "";
      end
      item = decoder_expected[core].pop_front();
      decoder_checked[core]++;
      decoder_lanes_checked += $countones(item.checked);
      for (int lane = 0; lane < LANES; lane++) begin
        if (item.checked[lane] && got[lane] !== item.data[lane]) begin
          return $sformatf("core %0d decoder read: %s", core,
                           lane_difference(got, item.data, item.checked));
        end
      end
      return "";
    endfunction

    // a read whose outcome is left open is counted but not checked
    function void load_read(int unsigned port, int unsigned core, bit enable, int unsigned bank,
                            int unsigned col, bit open);
      load_pending[port][core] = enable;
      if (enable) begin
        load_check[port][core] = known[core][bank][col] && !open;
        load_col[port][core] = col;
        load_expected[port][core] = bank_model[core][bank][col];
        load_reads[port]++;
      end
    endfunction

    // filler lanes read +127, the others 0 until the column is marked written, and a read that is
    // not taken leaves the output word as it was
    function void decoder_read(int unsigned core, bit take, int unsigned due, int unsigned bank,
                               int unsigned col, bit written, int unsigned low, int unsigned high,
                               bit open);
      decoder_expect_t item;
      if (!take) begin
        decoder_dropped[core]++;
        return;
      end
      item.due = due;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        item.checked[lane] = !open;
        if (lane >= low && lane < high) begin
          item.data[lane] = FILLER_VALUE;
        end else if (!written) begin
          item.data[lane] = '0;
        end else begin
          item.data[lane] = bank_model[core][bank][col][lane];
          item.checked[lane] = item.checked[lane] && known[core][bank][col];
        end
      end
      decoder_expected[core].push_back(item);
      decoder_reads[core]++;
    endfunction

    // a write whose outcome is left open makes its column unknown
    function void write(int unsigned port, int unsigned core, int unsigned bank, int unsigned col,
                        column_t data, bit open);
      bank_model[core][bank][col] = data;
      known[core][bank][col] = !open;
      load_writes[port]++;
    endfunction

    function int unsigned decoder_outstanding(int unsigned core);
      return decoder_expected[core].size();
    endfunction

  endclass

  // random columns and filler bounds for the benches
  class chan_mem_stimulus #(
      parameter int unsigned LANES = 32
  );
    typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

    static function column_t random_column();
      column_t column;
      for (int lane = 0; lane < LANES; lane++) begin
        case ($urandom_range(
            7
        ))
          0: column[lane] = FILLER_VALUE;
          1: column[lane] = -FILLER_VALUE;
          default: column[lane] = SOFT_W'(int'($urandom_range(2 * SOFT_MAX)) - int'(SOFT_MAX));
        endcase
      end
      return column;
    endfunction

    static function int unsigned random_bound();
      case ($urandom_range(
          5
      ))
        0: return 0;
        1: return LANES;
        default: return $urandom_range(LANES);
      endcase
    endfunction

    static function void random_bounds(output int unsigned low, output int unsigned high);
      int unsigned first;
      int unsigned second;
      first  = random_bound();
      second = random_bound();
      low    = (first < second) ? first : second;
      high   = (first < second) ? second : first;
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

`default_nettype wire
