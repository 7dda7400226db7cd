  task automatic run_cover(string name, output bit found);
    found = 1'b1;
    case (name)
      "cover_regs": test_cover_regs();
      "cover_encode": test_cover_encode();
      "cover_desc": test_cover_desc();
      default: found = 1'b0;
    endcase
  endtask

  // a write with the byte 0 strobe low leaves the byte 0 field alone, one with only byte 0 writes it
  task automatic strobe_byte0(bit [15:0] addr, bit [31:0] field, bit [31:0] first, string name);
    bit [31:0] value;
    env.axil.write(addr, first);
    env.expect_addr(addr, first & field, field, {name, " written with every strobe"});
    env.axil.write(addr, ~first, 4'b1110);
    env.expect_addr(addr, first & field, field, {name, " written without the byte 0 strobe"});
    env.axil.write(addr, ~first, 4'b0001);
    env.expect_addr(addr, ~first & field, field, {name, " written with the byte 0 strobe only"});
    env.axil.write(addr, first, 4'b0000);
    env.axil.read(addr, value);
    env.check((value & field) == (~first & field), $sformatf(
              "%s: a write with no strobe changed the field to 0x%08h", name, value & field));
  endtask

  task automatic test_cover_regs();
    env.reset();
    strobe_byte0(16'(hdr("ULN_REG_CONTROL")), 32'h3, 32'h0000_0001, "CONTROL");
    env.write_reg("ULN_REG_CONTROL", 0);
    strobe_byte0(16'(hdr("ULN_REG_ARB_MODE")), 32'hFF, 32'h0000_00A5, "ARB_MODE");
    strobe_byte0(16'(hdr("ULN_REG_IRQ_ENABLE")), 32'h7, 32'h0000_0005, "IRQ_ENABLE");
    env.write_reg("ULN_REG_IRQ_ENABLE", 0);
    strobe_byte0(16'(hdr("ULN_REG_CPL_CTRL")), 32'h1, 32'h0000_0001, "CPL_CTRL");
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      strobe_byte0(16'(uln_tb_ring_reg(q, hdr("ULN_RING_CTRL"))), 32'h1, q % 2, $sformatf(
                   "ring %0d CTRL", q));
      env.write_ring(q, "ULN_RING_CTRL", 0);
    end
  endtask

  // encodes whose TB CRC does not fit the last payload beat
  task automatic test_cover_encode();
    uln_tb_vec list[$];
    encode_vectors({cases_dir, "/cover.vec"}, list);
    encode_start(list[0]);
    foreach (list[i]) begin
      for (int copy = 0; copy < 6; copy++) begin
        env.post(encode_job(list[i], (i + copy) % NUM_QUEUES, copy, "TB CRC spill"));
      end
      env.service();
    end
    env.drain(1_000_000, "TB CRC spill encodes");
  endtask

  // E_r of 2^21 from a symbol count below 2^20: G 2^21, Qm 8, two layers
  task automatic test_cover_desc();
    uln_tb_vec vec = small_vector();
    uln_tb_job job;
    int desc = int'(hdr("ULN_ST_DESC_ERROR"));
    env.reset();
    env.start(vec, 8'hFF);
    job = make_job(vec, 6, "E_r of 2^21");
    job.overrides["g"] = 1 << 21;
    job.overrides["qm"] = 8;
    job.overrides["layers"] = 2;
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = desc;
    job.no_data = 1;
    env.check(env.build_status(job) == desc, $sformatf(
              "E_r of 2^21: testbench rule gives 0x%02h, descriptor error expected", env.build_status(job)));
    env.post(job);
    env.post(make_job(vec, 6, "valid descriptor after the error"));
    env.drain(200_000, "E_r range");
  endtask
