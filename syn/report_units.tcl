proc unit_of {name} {
  set top [lindex [split $name "/"] 0]
  foreach {pattern unit} {
    {*u_core*} core
    {*u_fe*} front_end
    {*u_dma_data*} data_master
    {*u_dma_harq*} harq_master
    {*u_seg*} seg_concat
    {*u_split*} seg_concat
    {*u_seq*} seg_concat
    {*u_concat*} seg_concat
    {*u_done_arb*} seg_concat
    {*u_input*} input_path
    {*u_harq*} harq_combiner
    {*u_enc*} encoder
  } {
    if {[string match $pattern $top]} {
      if {$unit == "core" && [regexp {g_core\\?\[([0-9]+)\\?\]} $top -> index]} {
        return core$index
      }
      return $unit
    }
  }
  return top_glue
}

