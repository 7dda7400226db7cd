`default_nettype none

package uln_tb_code_pkg;

  // lifting sizes, sets and base graph sizes that the model writes from py3gpp
  import "DPI-C" function int uln_tb_code_load(input string path);
  import "DPI-C" function string uln_tb_load_error();
  import "DPI-C" function int uln_tb_lifting_min();
  import "DPI-C" function int uln_tb_lifting_max();
  import "DPI-C" function int uln_tb_lifting_count();
  import "DPI-C" function int uln_tb_lifting_size(input int index);
  import "DPI-C" function int uln_tb_set_count();
  import "DPI-C" function int uln_tb_lifting_set(input int zc);
  import "DPI-C" function int uln_tb_set_base(input int set);
  import "DPI-C" function int uln_tb_graph(
    input int bg2,
    input string what
  );
  import "DPI-C" function longint uln_tb_segment(
    input longint tbs,
    input int bg2,
    input string what
  );

  function automatic void code_sizes_load();
    string path;
    if (!$value$plusargs("code_sizes=%s", path)) $fatal(1, "FAIL: no +code_sizes=<file>");
    if (uln_tb_code_load(path) != 0) $fatal(1, "FAIL: code sizes: %s", uln_tb_load_error());
  endfunction

  // Zc = a * 2^j, a being the smallest size of the set that holds Zc
  function automatic void lift_split(input int zc, output int a, output int j);
    int set;
    set = uln_tb_lifting_set(zc);
    if (set < 0) $fatal(1, "FAIL: %0d is not a lifting size", zc);
    a = uln_tb_set_base(set);
    j = 0;
    while ((a << j) < zc) j++;
    if ((a << j) != zc) $fatal(1, "FAIL: lifting size %0d is not %0d times a power of two", zc, a);
  endfunction

endpackage

`default_nettype wire
