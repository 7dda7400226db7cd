package rr_unit_pkg;
  import uln_pkg::*;

  // one block as read from a .rr vector or built by hand
  class rr_case;
    string name;
    int bg2;
    int zc;
    int kprime;
    int k;
    int n;
    int ncb;
    int k0;
    int e;
    int qm;
    int scale;
    int csi_en;
    byte unsigned llr[$];
    byte unsigned csi[$];
    int exp_top = -1;
    bit [MAX_COLS-1:0] exp_written;
    byte unsigned exp_bank[MAX_COLS][$];

    // placement when issued
    longint llr_addr;
    longint csi_addr;
    bit core;
    bit bank;
    longint issued;

    function new(string name);
      this.name = name;
    endfunction

    function rr_case clone();
      rr_case copy;
      copy = new(name);
      copy.bg2 = bg2;
      copy.zc = zc;
      copy.kprime = kprime;
      copy.k = k;
      copy.n = n;
      copy.ncb = ncb;
      copy.k0 = k0;
      copy.e = e;
      copy.qm = qm;
      copy.scale = scale;
      copy.csi_en = csi_en;
      copy.llr = llr;
      copy.csi = csi;
      copy.exp_top = exp_top;
      copy.exp_written = exp_written;
      for (int col = 0; col < MAX_COLS; col++) begin
        copy.exp_bank[col] = exp_bank[col];
      end
      return copy;
    endfunction

    function string describe();
      return $sformatf(
          "%s (bg2=%0d zc=%0d k0=%0d ncb=%0d e=%0d qm=%0d csi=%0d)",
          name,
          bg2,
          zc,
          k0,
          ncb,
          e,
          qm,
          csi_en
      );
    endfunction
  endclass

  function automatic void split(string line, ref string words[$]);
    int start = -1;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      byte ch = (i < line.len()) ? line.getc(i) : 8'h20;
      bit  blank = (ch == 8'h20 || ch == 8'h09 || ch == 8'h0a || ch == 8'h0d);
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic int nibble(byte ch);
    if (ch >= "0" && ch <= "9") return int'(ch) - int'("0");
    if (ch >= "a" && ch <= "f") return int'(ch) - int'("a") + 10;
    if (ch >= "A" && ch <= "F") return int'(ch) - int'("A") + 10;
    return -1;
  endfunction

  // appends the bytes of a hex string, false on a bad digit
  function automatic bit hex_bytes(string text, ref byte unsigned data[$]);
    if (text.len() % 2 != 0) return 1'b0;
    for (int i = 0; i < text.len(); i += 2) begin
      int hi = nibble(text.getc(i));
      int lo = nibble(text.getc(i + 1));
      if (hi < 0 || lo < 0) return 1'b0;
      data.push_back(8'(hi * 16 + lo));
    end
    return 1'b1;
  endfunction

  // reads every block of a .rr file, the error text is empty on success
  function automatic string read_rr(string path, ref rr_case cases[$]);
    int fd;
    string line;
    string words[$];
    rr_case current = null;
    int line_no = 0;

    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      split(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      if (words[0] == "rr") begin
        current = new($sformatf("%s:%0d", path, line_no));
        for (int i = 1; i < words.size(); i++) begin
          int eq = -1;
          string key;
          int value;
          for (int j = 0; j < words[i].len(); j++) begin
            if (words[i].getc(j) == "=") eq = j;
          end
          if (eq < 1) return $sformatf("%s:%0d: bad field %s", path, line_no, words[i]);
          key   = words[i].substr(0, eq - 1);
          value = words[i].substr(eq + 1, words[i].len() - 1).atoi();
          case (key)
            "bg2": current.bg2 = value;
            "zc": current.zc = value;
            "kprime": current.kprime = value;
            "k": current.k = value;
            "n": current.n = value;
            "ncb": current.ncb = value;
            "k0": current.k0 = value;
            "e": current.e = value;
            "qm": current.qm = value;
            "scale": current.scale = value;
            "csi_en": current.csi_en = value;
            default: return $sformatf("%s:%0d: unknown field %s", path, line_no, key);
          endcase
        end
      end else if (current == null) begin
        return $sformatf("%s:%0d: %s outside a block", path, line_no, words[0]);
      end else if (words[0] == "llr" && words.size() == 2) begin
        if (!hex_bytes(words[1], current.llr)) return $sformatf("%s:%0d: bad hex", path, line_no);
      end else if (words[0] == "csi" && words.size() == 2) begin
        if (!hex_bytes(words[1], current.csi)) return $sformatf("%s:%0d: bad hex", path, line_no);
      end else if (words[0] == "exp_top_col" && words.size() == 2) begin
        current.exp_top = words[1].atoi();
      end else if (words[0] == "exp_written") begin
        for (int i = 1; i < words.size(); i++) current.exp_written[words[i].atoi()] = 1'b1;
      end else if (words[0] == "exp_bank" && words.size() == 3) begin
        int col = words[1].atoi();
        if (!hex_bytes(words[2], current.exp_bank[col]))
          return $sformatf("%s:%0d: bad hex", path, line_no);
      end else if (words[0] == "end") begin
        if (current.llr.size() != current.e)
          return $sformatf("%s: %0d llr bytes, e=%0d", current.name, current.llr.size(), current.e);
        if (current.csi_en != 0 && current.csi.size() * current.qm != current.e) begin
          return $sformatf("%s: %0d csi bytes", current.name, current.csi.size());
        end
        for (int col = 0; col < MAX_COLS; col++) begin
          if (current.exp_written[col] && current.exp_bank[col].size() != current.zc) begin
            return $sformatf("%s: column %0d has %0d lanes", current.name, col,
                             current.exp_bank[col].size());
          end
        end
        cases.push_back(current);
        current = null;
      end else begin
        return $sformatf("%s:%0d: unexpected %s", path, line_no, words[0]);
      end
    end
    $fclose(fd);
    if (current != null) return $sformatf("%s: block without end", path);
    return "";
  endfunction

endpackage
