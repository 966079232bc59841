// DIRECTED TESTS FOR COVER POINTS
class rpk_tests_cover extends rpk_tests;

  function bit cover_record(int ring, int index, output rpk_pkg::record_t record);
    rpk_model_pkg::byte_q_t bytes;
    fw_mem_read(fw_cpl_base[ring] + 64'(16 * index), 16, bytes);
    record = rpk_model_pkg::record_from_bytes(bytes);
    return bytes.sum() with (int'(item)) != 0;
  endfunction

  // Two 1,024-bit jobs on each of four rings. Once a job runs, its ring is
  // aborted, and so is a ring that has work but no running job.
  task test_cover_busy_abort();
    rpk_model_pkg::rpk_job job;
    rpk_pkg::record_t record;
    logic [31:0] status;
    longint unsigned start;
    int running;
    int waiting;
    bit done;

    test_start();
    for (int ring = 0; ring < 4; ring++) fw_ring_setup(ring, 3, ring < 2);
    fw_clear_logs("cover_busy_abort");
    for (int ring = 0; ring < 4; ring++) begin
      for (int i = 0; i < 2; i++) begin
        job = test_dma_job(1024, 128, 128, 128, 128, $urandom_range(0, 15));
        job.name = $sformatf("busy_ring%0d_job%0d", ring, i);
        fw_post(ring, job);
      end
    end
    for (int ring = 0; ring < 4; ring++) fw_doorbell(ring);

    // Running job and its ring
    start = cycle_now();
    forever begin
      fw_read(FwRegStatus, status);
      if (status[1] || cycle_now() - start > TestSweepTimeout) break;
    end
    fw_check(status[1], "cover_busy_abort: no job started");
    running = int'(status[3:2]);
    waiting = (running + 2) % 4;
    fw_pending[running][0].may_abort = 1;
    $display("NOTE cover_busy_abort: ring %0d runs, rings %0d and %0d aborted", running, running,
             waiting);
    fw_write(fw_ring_reg(running, FwAbort), 32'h1);
    fw_write(fw_ring_reg(waiting, FwAbort), 32'h1);

    // Rings left enabled run both jobs, the aborted running ring records one
    for (int ring = 0; ring < 4; ring++) begin
      if (ring == running || ring == waiting) continue;
      fw_wait_ring(ring, TestJobTimeout, done);
    end
    start = cycle_now();
    while (!cover_record(running, 0, record) && cycle_now() - start < TestJobTimeout)
      wait_cycles(16);
    test_wait_idle(TestJobTimeout);
    fw_check(record.status == 8'(rpk_pkg::ST_ABORTED), $sformatf(
             "cover_busy_abort: ring %0d record status %s, expected ABORTED",
             running,
             rpk_model_pkg::status_name(
                 record.status
             )
             ));
    fw_check(!cover_record(running, 1, record), $sformatf(
             "cover_busy_abort: ring %0d ran its second job after the abort", running));
    fw_check(!cover_record(waiting, 0, record), $sformatf(
             "cover_busy_abort: ring %0d wrote a record after an abort with no running job", waiting
             ));
    fw_check(fw_reads_in(fw_desc_base[waiting], 128) == 0, $sformatf(
             "cover_busy_abort: ring %0d descriptors fetched after its abort", waiting));
    fw_read_expect(fw_ring_reg(running, FwCtrl), 1, 0, 32'h0, 32'h1,
                   "cover_busy_abort: ENABLE of the running ring");
    fw_read_expect(fw_ring_reg(waiting, FwCtrl), 1, 0, 32'h0, 32'h1,
                   "cover_busy_abort: ENABLE of the waiting ring");

    // Both aborted rings resume their remaining descriptors
    fw_ring_enable(running, 1);
    fw_ring_enable(waiting, 1);
    for (int ring = 0; ring < 4; ring++) begin
      fw_wait_ring(ring, TestJobTimeout, done);
      if (done) fw_check_ring(ring);
      else fw_pending[ring].delete();
    end
    fw_finish("cover_busy_abort");
  endtask

endclass

// DISPATCH
task automatic run_test_cover(input string name, output bit found);
  rpk_tests_cover tests = new();
  found = 1;
  case (name)
    "cover_busy_abort": tests.test_cover_busy_abort();
    default: found = 0;
  endcase
endtask
