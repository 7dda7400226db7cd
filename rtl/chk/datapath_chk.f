rtl/chk/uln_datapath_chk_shifter.sv
rtl/chk/uln_datapath_chk_cnu_min.sv
rtl/chk/uln_datapath_chk_cnu_upd.sv
rtl/chk/uln_datapath_chk_chan.sv
rtl/chk/uln_datapath_chk_bind.sv
