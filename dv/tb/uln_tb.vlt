`verilator_config

// testbench arithmetic mixes int, longint and bus widths, and relies on the usual extension
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// constructor arguments carry the names of the members they set
lint_off -rule VARHIDDEN -file "*dv/tb/*"

// the class files hold a few small classes each
lint_off -rule DECLFILENAME -file "*dv/tb/*"

// the memory model keeps its queues with blocking updates inside clocked blocks and shares one store
lint_off -rule BLKSEQ -file "*dv/tb/uln_tb_axi_mem.sv"
lint_off -rule MULTIDRIVENPROC -file "*dv/tb/uln_tb_axi_mem.sv"

// the clock and cycle counter start from a known value at time zero
lint_off -rule PROCASSINIT -file "*dv/tb/uln_tb_top.sv"

// interfaces and checkers carry every AXI signal, and the classes keep whole descriptor and
// register words and a few members for messages, of which only some are read
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// the register driver writes these through a virtual interface
lint_off -rule UNDRIVEN -file "*dv/tb/uln_tb_axil_if.sv"

// class members are set through object handles, which the lint does not follow
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh"
