module uln_blk_split
  import uln_pkg::*;
(
    uln_blk_if.sink blk,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    uln_blk_if.source dec,
    uln_blk_if.source enc
);

  logic to_enc;

  // tokens of one job are contiguous, so routing by the slot's opcode keeps each stream in order
  assign to_enc = (slot_job[blk.slot].desc.opcode == OP_ENCODE);

  assign dec.valid = blk.valid && !to_enc;
  assign dec.kind = blk.kind;
  assign dec.slot = blk.slot;
  assign dec.params = blk.params;
  assign dec.llr_offset = blk.llr_offset;
  assign dec.csi_offset = blk.csi_offset;
  assign dec.end_status = blk.end_status;

  assign enc.valid = blk.valid && to_enc;
  assign enc.kind = blk.kind;
  assign enc.slot = blk.slot;
  assign enc.params = blk.params;
  assign enc.llr_offset = blk.llr_offset;
  assign enc.csi_offset = blk.csi_offset;
  assign enc.end_status = blk.end_status;

  assign blk.ready = to_enc ? enc.ready : dec.ready;

endmodule
