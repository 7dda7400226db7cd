// one job of a vector file
class uln_tb_vec;
  static
  string
  job_keys[] = '{
      "queue",
      "op",
      "bg2",
      "rv",
      "qm",
      "layers",
      "early_term",
      "retry",
      "csi",
      "harq",
      "harq_first",
      "report",
      "offset_override",
      "offset",
      "retry_offset_override",
      "retry_offset",
      "lbrm",
      "tbs_lbrm",
      "max_iter",
      "scale",
      "harq_pid",
      "tag",
      "tbs",
      "g",
      "harq_format"
  };
  static
  string
  default_keys[] = '{"offset_bg1", "retry_offset_bg1", "offset_bg2", "retry_offset_bg2"};
  static
  string
  cpl_keys[] = '{
      "status",
      "blocks",
      "blocks_failed",
      "tb_crc_ok",
      "retry_used",
      "harq_invalid",
      "iter_max",
      "iter_total"
  };

  int index;
  string source;
  longint field[string];
  longint defaults[string];
  longint expected[string];
  byte unsigned llr[];
  byte unsigned csi[];
  byte unsigned payload[];
  byte unsigned report[];
  byte unsigned harq[];
  byte unsigned harq_image[];
  byte unsigned harq_preload[];

  // segmentation
  int c;
  int zc;
  int k_prime;
  int k;
  int n;

  function new(int index);
    this.index = index;
    source = uln_tb_vec_source(index);
    foreach (job_keys[i]) field[job_keys[i]] = uln_tb_vec_field(index, job_keys[i]);
    foreach (default_keys[i]) begin
      defaults[default_keys[i]] = uln_tb_vec_field(index, {"defaults.", default_keys[i]});
    end
    foreach (cpl_keys[i]) expected[cpl_keys[i]] = uln_tb_vec_field(index, {"exp.", cpl_keys[i]});
    copy_bytes(0, llr);
    copy_bytes(1, csi);
    copy_bytes(2, payload);
    copy_bytes(3, report);
    copy_bytes(4, harq);
    copy_bytes(5, harq_image);
    copy_bytes(6, harq_preload);
    if (!(field["harq_format"] inside {[0 : 2]}))
      $fatal(
          1, "FAIL: %s: harq_format %0d is not a soft-buffer format", source, field["harq_format"]
      );
    c = int'(uln_tb_segment(field["tbs"], int'(field["bg2"]), "c"));
    zc = int'(uln_tb_segment(field["tbs"], int'(field["bg2"]), "zc"));
    k_prime = int'(uln_tb_segment(field["tbs"], int'(field["bg2"]), "k_prime"));
    k = int'(uln_tb_segment(field["tbs"], int'(field["bg2"]), "k"));
    n = int'(uln_tb_segment(field["tbs"], int'(field["bg2"]), "n"));
  endfunction

  function void copy_bytes(int kind, ref byte unsigned data[]);
    data = new[uln_tb_vec_len(index, kind)];
    foreach (data[i]) data[i] = byte'(uln_tb_vec_byte(index, kind, i));
  endfunction

  function longint get(string key);
    if (!field.exists(key)) $fatal(1, "vector field %s unknown", key);
    return field[key];
  endfunction

  function int filler();
    return k - k_prime;
  endfunction

  function int n_cb();
    longint limited;
    if (field["lbrm"] == 0) return n;
    limited = (3 * field["tbs_lbrm"]) / (2 * c);
    return limited < n ? int'(limited) : n;
  endfunction

  // soft-buffer layout; a format of -1 means the vector's own
  function int harq_format();
    return int'(field["harq_format"]);
  endfunction

  static function int code_width(int format);
    case (format)
      1: return 6;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  static function int column_bytes(int format, int positions);
    return (code_width(format) * positions + 7) / 8;
  endfunction

  function int columns();
    return (n_cb() + zc - 1) / zc;
  endfunction

  function int last_column();
    return n_cb() - (columns() - 1) * zc;
  endfunction

  // byte offset of column j within a block
  function int column_offset(int j, int format = -1);
    if (format < 0) format = harq_format();
    return j * column_bytes(format, zc);
  endfunction

  // D, the bytes of one block
  function int block_bytes(int format = -1);
    if (format < 0) format = harq_format();
    return (columns() - 1) * column_bytes(format, zc) + column_bytes(format, last_column());
  endfunction

  // S, the bytes between blocks of one process
  function int soft_stride(int format = -1);
    return (block_bytes(format) + 63) / 64 * 64;
  endfunction

  // largest E over the blocks exceeds the non-filler positions of the circular buffer
  function bit repeats();
    longint unit = field["qm"] * field["layers"];
    longint e_max = unit * ((field["g"] / unit + c - 1) / c);
    return e_max > n_cb() - filler();
  endfunction

  function bit saturated();
    foreach (llr[i]) begin
      if (!(llr[i] inside {8'h7F, 8'h81, 8'h80})) return 0;
    end
    return llr.size() != 0;
  endfunction

  static function void load(string path, ref uln_tb_vec list[$]);
    int first = uln_tb_vec_count();
    int loaded = uln_tb_vec_load(path);
    if (loaded < 0) $fatal(1, "FAIL: vector file: %s", uln_tb_load_error());
    for (int i = first; i < first + loaded; i++) begin
      uln_tb_vec vec = new(i);
      list.push_back(vec);
    end
    $display("loaded %0d jobs from %s", loaded, path);
  endfunction
endclass

typedef enum int {
  EXPECT_MODEL,
  EXPECT_STATUS,
  EXPECT_MODEL_OR_ABORT
} uln_tb_expect_e;

// a job as posted to a ring
class uln_tb_job;
  uln_tb_vec vec;
  string label;
  int queue_id;
  int seq;
  int ring_index;
  longint overrides[string];
  bit noise;
  int noise_seed;
  int in_align = -1;
  int out_align = -1;
  byte unsigned in_data[];

  // buffers a test places itself, by kind (in, out, csi, report)
  longint unsigned placed[string];

  // memory
  longint unsigned in_addr;
  longint unsigned out_addr;
  longint unsigned csi_addr;
  longint unsigned report_addr;
  int in_bytes;
  int out_bytes;
  int csi_bytes;
  int report_bytes;
  uln_tb_region in_region;
  uln_tb_region out_region;
  uln_tb_region csi_region;
  uln_tb_region report_region;
  longint unsigned harq_addr;
  uln_tb_region harq_regions[$];
  int harq_process = -1;
  longint unsigned desc_addr;

  // HARQ ownership as seen at the ports
  longint unsigned last_response;
  longint unsigned record_request;
  longint unsigned queued_touches[$];
  longint unsigned shared_touches[$];

  // expectation
  uln_tb_expect_e expect_kind = EXPECT_MODEL;
  int exp_status;
  bit no_data;
  bit blocks_exact;
  int exp_harq_invalid = 0;

  // outcome
  bit posted;
  bit done;
  longint unsigned post_cycle;
  longint unsigned done_cycle;
  byte unsigned record[32];
  int cpl_index;
  int status;

  function new(uln_tb_vec vec, string label = "");
    this.vec   = vec;
    this.label = label;
    queue_id   = int'(vec.get("queue"));
  endfunction

  function longint value(string key);
    if (overrides.exists(key)) return overrides[key];
    return vec.get(key);
  endfunction

  // soft-buffer format the job is posted under
  function int harq_format();
    return int'(value("harq_format"));
  endfunction

  function int block_bytes();
    return vec.block_bytes(harq_format());
  endfunction

  function int soft_stride();
    return vec.soft_stride(harq_format());
  endfunction

  function bit harq_job();
    return value("op") == 1 && value("harq") != 0;
  endfunction

  function string name();
    return $sformatf("job q%0d seq %0d (%s%s%s)", queue_id, seq, vec.source,
                     label == "" ? "" : ", ", label);
  endfunction
endclass
