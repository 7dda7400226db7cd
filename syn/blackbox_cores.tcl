# top without its decoder cores, which are synthesized alone by synth-core
blackbox uln_dec_core*

# keep_hierarchy needs a cost on every instanced black box
setattr -mod -set gate_cost_equivalent 0 =uln_dec_core*
