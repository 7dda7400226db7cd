  task automatic run_kill_order(string name, output bit found);
    found = 1'b1;
    case (name)
      "kill_order_waiting": test_kill_order_waiting();
      "kill_order_pending": test_kill_order_pending();
      "kill_order_combining": test_kill_order_combining();
      "kill_order_between": test_kill_order_between();
      "kill_order_alone": test_kill_order_alone();
      "kill_order_later_first": test_kill_order_later_first();
      default: found = 1'b0;
    endcase
  endtask

  // two transport blocks of harq.vec, each a first transmission and its retransmission, both one
  // BG1 block at Qm 2, Zc 32 and Zc 16
  function void kill_vectors(ref uln_tb_vec first_pair[$], ref uln_tb_vec second_pair[$]);
    harq_vectors("harq.vec", 10, first_pair);
    harq_vectors("harq.vec", 1, second_pair);
    env.check(first_pair.size() == 2 && second_pair.size() == 2, $sformatf(
              "harq.vec holds %0d and %0d jobs on processes 10 and 1, pairs expected",
              first_pair.size(), second_pair.size()));
    env.check(first_pair[0].get("harq_first") != 0 && first_pair[1].get("harq_first") == 0 &&
              second_pair[0].get("harq_first") != 0 && second_pair[1].get("harq_first") == 0,
              "harq.vec processes 10 and 1 are not a first transmission and a retransmission each");
    env.check(first_pair[0].get("bg2") == 0 && second_pair[0].get("bg2") == 0 &&
              first_pair[0].get("qm") == 2 && second_pair[0].get("qm") == 2 &&
              first_pair[0].c == 1 && second_pair[0].c == 1,
              "harq.vec processes 10 and 1 are not single BG1 blocks at Qm 2");
    env.check(first_pair[0].expected["status"] == int'(hdr("ULN_ST_OK")),
              "the model does not decode the first transmission on process 10 with status OK");
  endfunction

  // The holder's first soft-buffer write response is kept at the memory, and every later response
  // on that ID waits behind it, so the holder keeps its process until the release.
  task automatic kill_hold(uln_tb_job holder, output uln_tb_hold hold);
    longint unsigned start;
    env.post(holder, 0);
    hold = env.harq_mem.add_hold(1, 1, holder.harq_addr,
                                 holder.harq_addr + longint'(holder.vec.c) * holder.soft_stride(),
                                 2'b00);
    env.advance(holder.queue_id);
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 200_000) env.wait_cycles(4);
    env.check(hold.waiting, $sformatf("%s: no soft-buffer write reached the memory",
                                      holder.name()));
  endtask

  task automatic kill_release(uln_tb_job holder, uln_tb_hold hold);
    env.check(!holder.done, $sformatf("%s completed with its soft-buffer write response held",
                                      holder.name()));
    env.harq_mem.release_hold(hold, 2);
    kill_wait(holder);
  endtask

  task automatic kill_wait_copied(uln_tb_job job);
    longint unsigned start = env.cycle();
    bit copied = 0;
    while (!copied && env.cycle() - start < 50_000) begin
      random_copied(job, copied);
      if (!copied) env.wait_cycles(env.poll_gap);
    end
    env.check(copied, $sformatf("%s was not copied into a slot", job.name()));
  endtask

  task automatic kill_abort(uln_tb_job job, string expected);
    int outcome;
    env.abort(job.queue_id, job.seq, outcome);
    env.check(outcome == int'(hdr(expected)), $sformatf("abort of %s answered %0d, %s expected",
                                                         job.name(), outcome, expected));
  endtask

  task automatic kill_wait(uln_tb_job job, longint unsigned timeout = 200_000);
    env.wait_job(job, timeout);
    if (job.done)
      $display("[%0d] record %0d of %s: status 0x%02h, HARQ_INVALID %0d, BLOCKS %0d", env.cycle(),
               job.cpl_index, job.name(), job.status, env.field(job, "harq_invalid"),
               env.field(job, "blocks"));
  endtask

  // a killed job whose record came while the holder still had its write response held
  function void kill_check_early(uln_tb_job killed, uln_tb_job holder);
    env.check(killed.done && !holder.done, $sformatf(
              "%s did not complete while %s held its process", killed.name(), holder.name()));
    env.check(!moved_data(killed), $sformatf("%s was killed before dispatch and moved data",
                                             killed.name()));
  endfunction

  // A combining job refused as HARQ invalid has BLOCKS 0, reads no input, writes no output and
  // makes no HARQ burst on its process after the holder's record.
  function void kill_check_refused(uln_tb_job job, longint unsigned since);
    longint unsigned first_read = harq_first_burst(job, 0, since);
    longint unsigned first_write = harq_first_burst(job, 1, since);
    env.check(job.done && env.field(job, "blocks") == 0, $sformatf(
              "%s: BLOCKS %0d, 0 expected for HARQ invalid", job.name(), env.field(job, "blocks")));
    env.check(!moved_data(job), $sformatf("%s moved data", job.name()));
    env.check(first_read == 0 && first_write == 0, $sformatf(
              "%s: HARQ read at cycle %0d and write at cycle %0d on its process", job.name(),
              first_read, first_write));
  endfunction

  // A first transmission of a new transport block is killed while it waits for the process, so the
  // holder's record comes after the kill. The retransmission must then find the process invalid
  // and leave the holder's soft buffer as it is.
  task automatic test_kill_order_waiting();
    uln_tb_vec first_pair[$];
    uln_tb_vec second_pair[$];
    uln_tb_job holder;
    uln_tb_job killed;
    uln_tb_job retransmission;
    uln_tb_hold hold;
    int pid = 30;

    kill_vectors(first_pair, second_pair);
    harq_start(first_pair[0]);
    holder = harq_job(first_pair[0], 0, pid, "first transmission holding the process");
    killed = harq_job(second_pair[0], 1, pid, "new first transmission killed while it waits");
    harq_expect_kill(killed, int'(hdr("ULN_ST_ABORTED")));
    killed.no_data = 1;
    retransmission = harq_job(second_pair[1], 2, pid, "retransmission after both records");
    harq_expect_invalid(retransmission);

    kill_hold(holder, hold);
    env.post(killed);
    kill_wait_copied(killed);
    env.wait_cycles(200);
    kill_abort(killed, "ULN_ABORT_KILLED");
    kill_wait(killed, 100_000);
    kill_check_early(killed, holder);
    harq_table('{pid}, "after the kill, with the holder open");

    kill_release(holder, hold);
    harq_table('{pid}, "after the holder's record, which came after the kill");

    env.post(retransmission);
    kill_wait(retransmission);
    kill_check_refused(retransmission, retransmission.post_cycle);
    env.check_soft_buffer(holder);
    harq_table('{pid}, "after the retransmission");
    env.drain(100_000, "kill while waiting");
  endtask

  // The new first transmission is posted with fetch stopped and aborted while pending. Once fetch
  // resumes it is copied while the holder is open, and completes and enters the process without
  // waiting for the holder.
  task automatic test_kill_order_pending();
    uln_tb_vec first_pair[$];
    uln_tb_vec second_pair[$];
    uln_tb_job holder;
    uln_tb_job killed;
    uln_tb_job retransmission;
    uln_tb_hold hold;
    bit [31:0] value;
    int pid = 30;

    kill_vectors(first_pair, second_pair);
    harq_start(first_pair[0]);
    holder = harq_job(first_pair[0], 0, pid, "first transmission holding the process");
    killed = harq_job(second_pair[0], 1, pid, "new first transmission aborted while pending");
    harq_expect_kill(killed, int'(hdr("ULN_ST_ABORTED")));
    killed.no_data = 1;
    retransmission = harq_job(second_pair[1], 2, pid, "retransmission after both records");
    harq_expect_invalid(retransmission);

    kill_hold(holder, hold);
    set_enable(0);
    env.post(killed);
    env.wait_cycles(500);
    kill_abort(killed, "ULN_ABORT_PENDING");
    env.read_ring(1, "ULN_RING_SEQ", value);
    env.check(int'(value[15:0]) == killed.seq, $sformatf(
              "ring 1 SEQ %0d with fetch stopped, the pending job was fetched", value[15:0]));
    harq_table('{}, "with the abort pending");
    set_enable(1);
    kill_wait(killed, 100_000);
    kill_check_early(killed, holder);
    harq_table('{pid}, "after the pending abort, with the holder open");

    kill_release(holder, hold);
    harq_table('{pid}, "after the holder's record, which came after the pending abort");

    env.post(retransmission);
    kill_wait(retransmission);
    kill_check_refused(retransmission, retransmission.post_cycle);
    env.check_soft_buffer(holder);
    harq_table('{pid}, "after the retransmission");
    env.drain(100_000, "pending abort behind a holder");
  endtask

  // the same order with the killed job a combining job of the holder's transport block
  task automatic test_kill_order_combining();
    uln_tb_vec first_pair[$];
    uln_tb_vec second_pair[$];
    uln_tb_job holder;
    uln_tb_job killed;
    uln_tb_job retransmission;
    uln_tb_hold hold;
    int pid = 30;

    kill_vectors(first_pair, second_pair);
    harq_start(first_pair[0]);
    holder = harq_job(first_pair[0], 0, pid, "first transmission holding the process");
    killed = harq_job(first_pair[1], 1, pid, "combining job killed while it waits");
    harq_expect_kill(killed, int'(hdr("ULN_ST_ABORTED")));
    killed.no_data = 1;
    retransmission = harq_job(first_pair[1], 2, pid, "combining job after both records");
    harq_expect_invalid(retransmission);

    kill_hold(holder, hold);
    env.post(killed);
    kill_wait_copied(killed);
    env.wait_cycles(200);
    kill_abort(killed, "ULN_ABORT_KILLED");
    kill_wait(killed, 100_000);
    kill_check_early(killed, holder);
    harq_table('{pid}, "after the kill, with the holder open");

    kill_release(holder, hold);
    harq_table('{pid}, "after the holder's record, which came after the kill");

    env.post(retransmission);
    kill_wait(retransmission);
    kill_check_refused(retransmission, retransmission.post_cycle);
    env.check_soft_buffer(holder);
    harq_table('{pid}, "after the combining job");
    env.drain(100_000, "combining job killed while waiting");
  endtask

  // A combining job copied between the holder and the killed job waits for the holder, and once
  // dispatched finds the process invalid.
  task automatic test_kill_order_between();
    uln_tb_vec first_pair[$];
    uln_tb_vec second_pair[$];
    uln_tb_job holder;
    uln_tb_job between;
    uln_tb_job killed;
    uln_tb_hold hold;
    int pid = 30;

    kill_vectors(first_pair, second_pair);
    harq_start(first_pair[0]);
    holder = harq_job(first_pair[0], 0, pid, "first transmission holding the process");
    between = harq_job(first_pair[1], 1, pid, "combining job copied before the killed job");
    harq_expect_invalid(between);
    killed = harq_job(second_pair[0], 2, pid, "new first transmission killed while it waits");
    harq_expect_kill(killed, int'(hdr("ULN_ST_ABORTED")));
    killed.no_data = 1;

    kill_hold(holder, hold);
    env.post(between);
    kill_wait_copied(between);
    env.post(killed);
    kill_wait_copied(killed);
    env.wait_cycles(200);
    kill_abort(killed, "ULN_ABORT_KILLED");
    kill_wait(killed, 100_000);
    kill_check_early(killed, holder);
    env.check(!between.done, $sformatf("%s completed while the holder was open", between.name()));
    harq_table('{pid}, "after the kill, with the holder open");

    kill_release(holder, hold);
    kill_wait(between);
    kill_check_refused(between, holder.record_request);
    env.check_soft_buffer(holder);
    harq_table('{pid}, "after the combining job copied between");
    env.drain(100_000, "combining job copied between the holder and the kill");
  endtask

  // a first transmission alone removes an entry made by an earlier kill
  task automatic test_kill_order_alone();
    uln_tb_vec first_pair[$];
    uln_tb_vec second_pair[$];
    uln_tb_job killed;
    uln_tb_job first;
    uln_tb_job combining;
    int pid = 30;

    kill_vectors(first_pair, second_pair);
    harq_start(first_pair[0]);
    harq_read_kill(second_pair[0], pid, "first transmission killed by an LLR read error", killed);
    kill_wait(killed);
    harq_table('{pid}, "after the read-error kill");

    first = harq_job(first_pair[0], 1, pid, "first transmission alone on the process");
    env.post(first);
    kill_wait(first);
    harq_table('{}, "after the first transmission");

    combining = harq_job(first_pair[1], 2, pid, "combining job after the first transmission");
    env.post(combining);
    kill_wait(combining);
    harq_table('{}, "after the combining job");
    env.drain(100_000, "first transmission alone");
  endtask

  // A first transmission copied after the killed job, while the holder still runs, removes the
  // entry with its own record, and the holder's record before it leaves the entry.
  task automatic test_kill_order_later_first();
    uln_tb_vec first_pair[$];
    uln_tb_vec second_pair[$];
    uln_tb_job holder;
    uln_tb_job killed;
    uln_tb_job later;
    uln_tb_job combining;
    uln_tb_hold hold;
    int pid = 30;

    kill_vectors(first_pair, second_pair);
    harq_start(first_pair[0]);
    holder = harq_job(second_pair[0], 0, pid, "first transmission holding the process");
    killed = harq_job(second_pair[0], 1, pid, "first transmission killed while it waits");
    harq_expect_kill(killed, int'(hdr("ULN_ST_ABORTED")));
    killed.no_data = 1;
    later = harq_job(first_pair[0], 2, pid, "first transmission copied after the killed job");
    combining = harq_job(first_pair[1], 3, pid, "combining job after the later first transmission");

    kill_hold(holder, hold);
    env.post(killed);
    kill_wait_copied(killed);
    env.post(later);
    kill_wait_copied(later);
    env.wait_cycles(200);
    kill_abort(killed, "ULN_ABORT_KILLED");
    kill_wait(killed, 100_000);
    kill_check_early(killed, holder);
    harq_table('{pid}, "after the kill, with the holder open");

    kill_release(holder, hold);
    kill_wait(holder);
    harq_table('{pid}, "after the holder's record");
    kill_wait(later);
    harq_table('{}, "after the later first transmission");

    env.post(combining);
    kill_wait(combining);
    harq_table('{}, "after the combining job");
    env.drain(100_000, "later first transmission");
  endtask
