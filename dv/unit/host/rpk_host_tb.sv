// Unit testbench of the host interface with models of the DMA, sequencer and sweeps.
/* verilator lint_off BLKSEQ */  // the bus models keep their queues with blocking updates
/* verilator lint_off UNUSEDSIGNAL */  // helpers read only the fields that a check needs
module rpk_host_tb
  import rpk_pkg::*;
  import rpk_host_pkg::*;
();

  // BENCH SETTINGS
  localparam int unsigned BootSweepCycles = 1024;
  localparam int unsigned WorkSweepCycles = 1024;
  localparam int unsigned Watchdog = 2_000_000;
  localparam longint unsigned RingBase = 64'h00_8000_0000;
  localparam longint unsigned CplBase = 64'h00_9000_0000;

  // Ring register offsets
  localparam logic [11:0] OffDescLo = 12'h00;
  localparam logic [11:0] OffDescHi = 12'h04;
  localparam logic [11:0] OffCplLo = 12'h08;
  localparam logic [11:0] OffCplHi = 12'h0C;
  localparam logic [11:0] OffSize = 12'h10;
  localparam logic [11:0] OffCtrl = 12'h14;
  localparam logic [11:0] OffProd = 12'h18;
  localparam logic [11:0] OffCons = 12'h1C;
  localparam logic [11:0] OffIrqStatus = 12'h20;
  localparam logic [11:0] OffIrqEnable = 12'h24;
  localparam logic [11:0] OffAbort = 12'h28;
  localparam logic [11:0] OffRingStatus = 12'h2C;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cyc;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cyc <= '0;
    else cyc <= cyc + 1;
  end

  int errors;
  int checks;

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL @%0d: %s", cyc, what);
    end
  endfunction

  // DUT
  logic [ApbAw-1:0] paddr;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [ApbDw-1:0] pwdata;
  logic [      3:0] pstrb;
  logic [      2:0] pprot;
  logic             pready;
  logic [ApbDw-1:0] prdata;
  logic             pslverr;
  logic             irq;

  rpk_dma_if dma ();
  rpk_job_if seq ();
  rpk_sweep_if sweep ();

  rpk_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .irq    (irq),
      .dma    (dma.host),
      .job    (seq.host),
      .sweep  (sweep.host)
  );

  // MEMORY
  logic [7:0] mem  [longint unsigned];
  logic [1:0] fault[longint unsigned];  // error response by command address

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void put_desc(longint unsigned addr, desc_t desc);
    logic [511:0] bits;
    bits = desc;
    for (int i = 0; i < 64; i++) mem[addr+64'(i)] = bits[8*i+:8];
  endfunction

  function automatic record_t get_record(longint unsigned addr);
    logic [127:0] bits;
    for (int i = 0; i < 16; i++) bits[8*i+:8] = mem_byte(addr + 64'(i));
    return record_t'(bits);
  endfunction

  function automatic void clear_record(longint unsigned addr);
    for (int i = 0; i < 16; i++) mem.delete(addr + 64'(i));
  endfunction

  // DMA MODEL
  // Commands run in order with random latency. A RECORD raises AWVALID
  // RecordAwDelay cycles after it is accepted by an idle DMA.
  typedef struct {
    dma_cmd_t        cmd;
    longint unsigned accepted;
    longint unsigned ready_at;
    logic            aw;
    logic            desc_sent;
  } dma_entry_t;

  typedef struct {
    dma_cmd_t        cmd;
    longint unsigned cycle;
  } cmd_log_t;

  dma_entry_t dma_queue[$];
  cmd_log_t cmd_log[$];
  int dma_dropped;
  logic ready_random;
  logic record_issued_q;

  assign dma.cmd_ready = !dma.abort && ready_random;
  assign dma.idle = dma_queue.size() == 0;
  assign dma.record_issued = record_issued_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_queue.delete();
      ready_random    <= 1'b1;
      record_issued_q <= 1'b0;
      dma.done        <= 1'b0;
      dma.err         <= 1'b0;
      dma.err_write   <= 1'b0;
      dma.err_resp    <= 2'b00;
      dma.desc_valid  <= 1'b0;
      dma.desc_data   <= '0;
    end else begin
      dma.done       <= 1'b0;
      dma.err        <= 1'b0;
      dma.err_write  <= 1'b0;
      dma.err_resp   <= 2'b00;
      dma.desc_valid <= 1'b0;

      // head of the queue
      if (dma_queue.size() != 0) begin
        dma_entry_t head;
        head = dma_queue[0];
        if (dma.abort && !head.aw) begin
          dma.done <= 1'b1;
          dma_dropped++;
          void'(dma_queue.pop_front());
        end else if (cyc >= head.ready_at) begin
          logic [1:0] resp;
          resp = fault.exists(longint'(head.cmd.addr)) ? fault[longint'(head.cmd.addr)] : 2'b00;
          unique case (head.cmd.op)
            DMA_FETCH: begin
              if (resp != 2'b00) begin
                dma.done     <= 1'b1;
                dma.err      <= 1'b1;
                dma.err_resp <= resp;
                void'(dma_queue.pop_front());
              end else if (!head.desc_sent) begin
                logic [511:0] bits;
                for (int i = 0; i < 64; i++) bits[8*i+:8] = mem_byte(64'(head.cmd.addr) + 64'(i));
                dma.desc_valid <= 1'b1;
                dma.desc_data  <= bits;
                if ($urandom_range(1, 0) == 1) begin
                  dma.done <= 1'b1;
                  void'(dma_queue.pop_front());
                end else begin
                  dma_queue[0].desc_sent = 1'b1;
                end
              end else begin
                dma.done <= 1'b1;
                void'(dma_queue.pop_front());
              end
            end
            DMA_LOAD, DMA_STORE: begin
              dma.done      <= 1'b1;
              dma.err       <= resp != 2'b00;
              dma.err_write <= (resp != 2'b00) && (head.cmd.op == DMA_STORE);
              dma.err_resp  <= resp;
              void'(dma_queue.pop_front());
            end
            default: begin
              if (!head.aw) begin
                record_issued_q <= 1'b1;
                dma_queue[0].aw = 1'b1;
                dma_queue[0].ready_at = cyc + longint'($urandom_range(12, 2));
              end else begin
                if (resp == 2'b00) begin
                  logic [127:0] bits;
                  bits = head.cmd.record;
                  for (int i = 0; i < 16; i++) mem[64'(head.cmd.addr)+64'(i)] = bits[8*i+:8];
                end
                dma.done      <= 1'b1;
                dma.err       <= resp != 2'b00;
                dma.err_write <= resp != 2'b00;
                dma.err_resp  <= resp;
                void'(dma_queue.pop_front());
              end
            end
          endcase
        end
      end

      // accept
      if (dma.cmd_valid && dma.cmd_ready) begin
        dma_entry_t entry;
        entry.cmd       = dma.cmd;
        entry.accepted  = cyc;
        entry.aw        = 1'b0;
        entry.desc_sent = 1'b0;
        if (dma.cmd.op == DMA_RECORD) begin
          entry.ready_at = cyc + 64'(RecordAwDelay) - 64'd1;
        end else begin
          entry.ready_at = cyc + longint'($urandom_range(8, 1));
        end
        dma_queue.push_back(entry);
        cmd_log.push_back('{dma.cmd, cyc});
        record_issued_q <= 1'b0;
      end

      // An idle DMA takes a command at once, as the record timing needs.
      ready_random <= (dma_queue.size() == 0) || ($urandom_range(3, 0) != 0);
    end
  end

  // SEQUENCER MODEL
  status_e seq_status_plan;
  int seq_cycles_plan;
  int seq_starts;
  int seq_aborts;
  job_t seq_job_log[$];
  logic seq_running;
  int seq_count;
  logic [CountW-1:0] seq_products0;
  logic [CountW-1:0] seq_products1;

  assign seq.idle = !seq_running;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_running   <= 1'b0;
      seq_count     <= 0;
      seq.done      <= 1'b0;
      seq.status    <= ST_OK;
      seq.products0 <= '0;
      seq.products1 <= '0;
    end else begin
      seq.done <= 1'b0;
      if (seq.start) begin
        seq_running <= 1'b1;
        seq_count   <= seq_cycles_plan;
        seq_starts++;
        seq_job_log.push_back(seq.params);
      end else if (seq_running) begin
        if (seq.abort) begin
          seq_running   <= 1'b0;
          seq.done      <= 1'b1;
          seq.status    <= ST_ABORTED;
          seq.products0 <= 32'(seq_count);
          seq.products1 <= 32'd7;
          seq_aborts++;
        end else if (seq_count == 0) begin
          seq_running   <= 1'b0;
          seq.done      <= 1'b1;
          seq.status    <= seq_status_plan;
          seq.products0 <= seq_products0;
          seq.products1 <= seq_products1;
        end else begin
          seq_count <= seq_count - 1;
        end
      end
    end
  end

  // SWEEP MODEL
  int sweep_count;
  int sweep_reqs;

  assign sweep.busy = sweep_count != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_count     <= BootSweepCycles;
      sweep.boot_done <= 1'b0;
    end else begin
      if (sweep_count == 1 && !sweep.boot_done) sweep.boot_done <= 1'b1;
      if (sweep.req) begin
        check(sweep.kind == SWEEP_WORK && sweep.slot == '0, "an abort requests SWEEP_WORK");
        sweep_count <= WorkSweepCycles;
        sweep_reqs++;
      end else if (sweep_count != 0) begin
        sweep_count <= sweep_count - 1;
      end
    end
  end

  // INTERFACE MONITORS
  longint unsigned t_fetch;
  longint unsigned t_aw;
  logic            fetch_seen_q;
  logic            aw_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_seen_q <= 1'b0;
      aw_seen_q    <= 1'b0;
    end else begin
      fetch_seen_q <= dma.cmd_valid && (dma.cmd.op == DMA_FETCH);
      aw_seen_q    <= dma.record_issued;
      if (dma.cmd_valid && (dma.cmd.op == DMA_FETCH) && !fetch_seen_q) t_fetch <= cyc;
      if (dma.record_issued && !aw_seen_q) t_aw <= cyc;
    end
  end

  always_ff @(posedge clk) begin
    if (cyc > 64'(Watchdog)) begin
      $display("FAIL: watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

  // APB DRIVER
  longint unsigned t_access;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic nonsecure, input logic [3:0] strb, output logic [31:0] rdata,
                     output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = {1'b0, nonsecure, 1'b0};
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready, $sformatf("pready high in the access phase (addr %03h)", addr));
    rdata    = prdata;
    error    = pslverr;
    t_access = cyc;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic nonsecure = 0,
                    input logic expect_error = 0);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, nonsecure, 4'b1111, rdata, error);
    check(error == expect_error, $sformatf(
          "write %03h=%08h pslverr %0d, expected %0d", addr, data, error, expect_error));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input logic nonsecure = 0,
                    input logic expect_error = 0);
    logic error;
    apb(1'b0, addr, 32'h0, nonsecure, 4'b0000, data, error);
    check(error == expect_error, $sformatf(
          "read %03h pslverr %0d, expected %0d", addr, error, expect_error));
    if (error) check(data == 32'h0, "read with pslverr returns 0");
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected,
                          input logic nonsecure = 0);
    logic [31:0] data;
    rd(addr, data, nonsecure, 1'b0);
    check(data == expected, $sformatf("read %03h = %08h, expected %08h", addr, data, expected));
  endtask

  function automatic logic [11:0] ring_reg(int ring, logic [11:0] offset);
    return 12'h100 + 12'(ring * 'h40) + offset;
  endfunction

  task automatic idle_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // RING HELPERS
  int unsigned prod_shadow[NumRings];
  int unsigned size_shadow[NumRings];
  longint unsigned desc_base_of[NumRings];
  longint unsigned cpl_base_of[NumRings];

  task automatic ring_setup(int ring, int size_log2, logic secure_ring, logic nonsecure = 0);
    desc_base_of[ring] = RingBase + 64'(ring) * 64'h10_0000;
    cpl_base_of[ring]  = CplBase + 64'(ring) * 64'h1_0000;
    wr(ring_reg(ring, OffCtrl), {30'b0, secure_ring, 1'b0}, nonsecure);
    wr(ring_reg(ring, OffDescLo), 32'(desc_base_of[ring]), nonsecure);
    wr(ring_reg(ring, OffDescHi), 32'(desc_base_of[ring] >> 32), nonsecure);
    wr(ring_reg(ring, OffCplLo), 32'(cpl_base_of[ring]), nonsecure);
    wr(ring_reg(ring, OffCplHi), 32'(cpl_base_of[ring] >> 32), nonsecure);
    wr(ring_reg(ring, OffSize), 32'(size_log2), nonsecure);
    wr(ring_reg(ring, OffIrqEnable), 32'h3, nonsecure);
    prod_shadow[ring] = 0;
    size_shadow[ring] = 1 << size_log2;
    for (int i = 0; i < size_shadow[ring]; i++) clear_record(cpl_base_of[ring] + 16 * i);
  endtask

  task automatic ring_enable(int ring, logic secure_ring, logic nonsecure = 0);
    wr(ring_reg(ring, OffCtrl), {30'b0, secure_ring, 1'b1}, nonsecure);
  endtask

  // Writes a descriptor at the next index without ringing the doorbell.
  task automatic post(int ring, desc_t desc);
    put_desc(desc_base_of[ring] + 64 * prod_shadow[ring], desc);
    clear_record(cpl_base_of[ring] + 16 * prod_shadow[ring]);
    prod_shadow[ring] = (prod_shadow[ring] + 1) % size_shadow[ring];
  endtask

  task automatic doorbell(int ring, logic nonsecure = 0);
    wr(ring_reg(ring, OffProd), prod_shadow[ring], nonsecure);
  endtask

  task automatic wait_cons(int ring, int unsigned target, logic nonsecure = 0);
    logic [31:0] value;
    int polls;
    polls = 0;
    do begin
      idle_cycles(20);
      rd(ring_reg(ring, OffCons), value, nonsecure);
      polls++;
    end while (value != target && polls < 5000);
    check(value == target, $sformatf("ring %0d CONS reached %0d (is %0d)", ring, target, value));
  endtask

  task automatic wait_idle();
    int polls;
    polls = 0;
    while ((u_host.job_active || dma.cmd_valid || dma_queue.size() != 0) && polls < 100000) begin
      @(posedge clk);
      polls++;
    end
    check(polls < 100000, "engine went idle");
  endtask

  // DESCRIPTORS
  function automatic desc_t modmul(int bits, longint unsigned data);
    desc_t desc;
    int bytes;
    bytes          = (bits + 7) / 8;
    desc           = '0;
    desc.opcode    = OP_MODMUL;
    desc.bits      = 13'(bits);
    desc.len_a     = 16'(bytes);
    desc.len_b     = 16'(bytes);
    desc.len_n     = 16'(bytes);
    desc.len_out   = 16'(bytes);
    desc.addr_a    = data;
    desc.addr_b    = data + 64'h1000;
    desc.addr_n    = data + 64'h2000;
    desc.addr_out  = data + 64'h3000;
    desc.reserved6 = 64'hdead_beef_0000_0006;
    return desc;
  endfunction

  function automatic desc_t modexp(int bits, int ebits, longint unsigned data);
    desc_t desc;
    desc        = modmul(bits, data);
    desc.opcode = OP_MODEXP_PUB;
    desc.ebits  = 13'(ebits);
    desc.len_b  = 16'((ebits + 7) / 8);
    return desc;
  endfunction

  function automatic desc_t modinv(int bits, longint unsigned data);
    desc_t desc;
    desc        = modmul(bits, data);
    desc.opcode = OP_MODINV;
    desc.len_b  = 16'hffff;  // unused operand, must not be checked
    desc.addr_b = 64'hffff_ffff_ffff_ffff;
    return desc;
  endfunction

  // Commands logged since a mark, in order.
  function automatic int log_mark();
    return cmd_log.size();
  endfunction

  function automatic int count_ops(int mark, dma_op_e op);
    int n;
    n = 0;
    for (int i = mark; i < cmd_log.size(); i++) if (cmd_log[i].cmd.op == op) n++;
    return n;
  endfunction

  function automatic dma_cmd_t nth_op(int mark, dma_op_e op, int nth);
    int n;
    n = 0;
    for (int i = mark; i < cmd_log.size(); i++) begin
      if (cmd_log[i].cmd.op == op) begin
        if (n == nth) return cmd_log[i].cmd;
        n++;
      end
    end
    return '0;
  endfunction

  // RECORD CHECK
  task automatic expect_record(int ring, int unsigned index, status_e status, logic phase,
                               logic bus_write = 0, logic [1:0] bus_resp = 0,
                               logic check_cycles = 0);
    record_t rec;
    rec = get_record(cpl_base_of[ring] + 16 * index);
    check(rec.status == status, $sformatf(
          "ring %0d index %0d status %02h, expected %02h", ring, index, rec.status, status));
    check(rec.phase == phase, $sformatf(
          "ring %0d index %0d phase %0d, expected %0d", ring, index, rec.phase, phase));
    check(rec.index == 10'(index), $sformatf("record index %0d, expected %0d", rec.index, index));
    check(rec.bus_write == bus_write, "record bus_write");
    check(rec.bus_resp == bus_resp, $sformatf(
          "record bus_resp %0d, expected %0d", rec.bus_resp, bus_resp));
    check(rec.reserved0 == '0 && rec.reserved1 == '0, "record reserved bits zero");
    if (check_cycles) begin
      check(
          rec.cycles == 32'(t_aw - t_fetch), $sformatf(
          "record cycles %0d, expected %0d from FETCH to the record AW", rec.cycles, t_aw - t_fetch
          ));
    end
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    $display("test: reset values");
    rd_check(12'h000, 32'h5250_4B01);
    rd_check(12'h004, 32'h0010_0084);
    rd(12'h008, data);
    check(data[0] == 1'b1, "STATUS.SWEEP high during the reset sweep");
    check(data[1] == 1'b0, "STATUS.BUSY low after reset");
    for (int r = 0; r < NumRings; r++) begin
      rd_check(ring_reg(r, OffSize), 32'd2);
      rd_check(ring_reg(r, OffCtrl), 32'd0);
      rd_check(ring_reg(r, OffProd), 32'd0);
      rd_check(ring_reg(r, OffCons), 32'd0);
      rd_check(ring_reg(r, OffRingStatus), 32'h4);
      rd_check(ring_reg(r, OffDescLo), 32'd0);
      rd_check(ring_reg(r, OffCplHi), 32'd0);
      rd_check(ring_reg(r, OffIrqStatus), 32'd0);
      rd_check(ring_reg(r, OffAbort), 32'd0);
    end
    while (!sweep.boot_done) @(posedge clk);
    idle_cycles(2);
    rd(12'h008, data);
    check(data[0] == 1'b0, "STATUS.SWEEP low after the reset sweep");
  endtask

  task automatic test_register_rules();
    logic [31:0] data;
    logic error;
    $display("test: register rules");

    // unmapped, unaligned and read-only
    rd(12'h010, data, 0, 1);
    rd(12'h0FC, data, 0, 1);
    rd(12'h200, data, 0, 1);
    rd(ring_reg(1, 12'h30), data, 0, 1);
    rd(ring_reg(1, 12'h3C), data, 0, 1);
    rd(12'h002, data, 0, 1);
    wr(12'h000, 32'h1, 0, 1);
    wr(12'h008, 32'h1, 0, 1);
    wr(ring_reg(0, OffCons), 32'h1, 0, 1);
    wr(ring_reg(0, OffRingStatus), 32'h1, 0, 1);

    // strobes
    apb(1'b1, ring_reg(0, OffIrqEnable), 32'h3, 1'b0, 4'b0111, data, error);
    check(error, "partial strobe write gives pslverr");
    rd_check(ring_reg(0, OffIrqEnable), 32'h0);

    // base fields
    wr(ring_reg(0, OffDescLo), 32'hFFFF_FFFF);
    rd_check(ring_reg(0, OffDescLo), 32'hFFFF_FFC0);
    wr(ring_reg(0, OffDescHi), 32'hFFFF_FFFF);
    rd_check(ring_reg(0, OffDescHi), 32'h0000_00FF);
    wr(ring_reg(0, OffCplLo), 32'hFFFF_FFFF);
    rd_check(ring_reg(0, OffCplLo), 32'hFFFF_FFF0);

    // size range and side effects
    wr(ring_reg(0, OffSize), 32'd1, 0, 1);
    wr(ring_reg(0, OffSize), 32'd11, 0, 1);
    wr(ring_reg(0, OffSize), 32'd0, 0, 1);
    rd_check(ring_reg(0, OffSize), 32'd2);
    wr(ring_reg(0, OffSize), 32'd10);
    wr(ring_reg(0, OffProd), 32'd1023);
    wr(ring_reg(0, OffProd), 32'd1024, 0, 1);
    rd_check(ring_reg(0, OffProd), 32'd1023);
    wr(ring_reg(0, OffSize), 32'd3);
    rd_check(ring_reg(0, OffProd), 32'd0);
    rd_check(ring_reg(0, OffCons), 32'd0);
    wr(ring_reg(0, OffProd), 32'd8, 0, 1);
    wr(ring_reg(0, OffProd), 32'd7);
    wr(ring_reg(0, OffProd), 32'd0);

    // locked fields while enabled
    wr(ring_reg(0, OffCtrl), 32'h1);
    wr(ring_reg(0, OffDescLo), 32'h0, 0, 1);
    wr(ring_reg(0, OffDescHi), 32'h0, 0, 1);
    wr(ring_reg(0, OffCplLo), 32'h0, 0, 1);
    wr(ring_reg(0, OffCplHi), 32'h0, 0, 1);
    wr(ring_reg(0, OffSize), 32'd4, 0, 1);
    wr(ring_reg(0, OffCtrl), 32'h3, 0, 1);
    rd_check(ring_reg(0, OffSize), 32'd3);
    rd_check(ring_reg(0, OffCtrl), 32'h1);
    wr(ring_reg(0, OffCtrl), 32'h1);
    wr(ring_reg(0, OffCtrl), 32'h0);
    wr(ring_reg(0, OffDescLo), 32'h0);
    wr(ring_reg(0, OffDescHi), 32'h0);
    wr(ring_reg(0, OffCplLo), 32'h0);
    wr(ring_reg(0, OffCplHi), 32'h0);

    // security
    wr(ring_reg(2, OffCtrl), 32'h2, 1, 1);
    rd_check(ring_reg(2, OffCtrl), 32'h0, 1);
    wr(ring_reg(2, OffCtrl), 32'h2);
    rd(ring_reg(2, OffCtrl), data, 1, 1);
    wr(ring_reg(2, OffProd), 32'h1, 1, 1);
    wr(ring_reg(2, OffAbort), 32'h1, 1, 1);
    rd(ring_reg(2, OffCons), data, 1, 1);
    rd_check(ring_reg(2, OffCtrl), 32'h2);
    wr(ring_reg(2, OffCtrl), 32'h0, 1, 1);
    wr(ring_reg(2, OffCtrl), 32'h0);
    rd_check(ring_reg(2, OffCtrl), 32'h0, 1);

    // ABORT of a ring with no job only clears ENABLE
    wr(ring_reg(3, OffCtrl), 32'h1);
    wr(ring_reg(3, OffAbort), 32'h0);
    rd_check(ring_reg(3, OffCtrl), 32'h1);
    wr(ring_reg(3, OffAbort), 32'h1);
    rd_check(ring_reg(3, OffCtrl), 32'h0);
    rd_check(ring_reg(3, OffAbort), 32'h0);
    check(cmd_log.size() == 0, "no DMA command without work");
    check(sweep_reqs == 0, "no sweep without a job");
  endtask

  task automatic test_single_job();
    int mark;
    desc_t desc;
    dma_cmd_t cmd;
    job_t job;
    logic [31:0] data;
    $display("test: single MODMUL job");
    ring_setup(0, 2, 1'b0);
    ring_enable(0, 1'b0);
    seq_status_plan = ST_OK;
    seq_cycles_plan = 40;
    seq_products0   = 32'd1234;
    seq_products1   = 32'd99;
    desc            = modmul(1000, 64'h12_0000_0003);
    mark            = log_mark();
    post(0, desc);
    doorbell(0);
    rd(12'h008, data);
    check(data == 32'h2, $sformatf("STATUS %0h during a ring 0 job", data));
    rd_check(ring_reg(0, OffRingStatus), 32'h5);
    wait_cons(0, 1);
    wait_idle();

    check(count_ops(mark, DMA_FETCH) == 1, "one FETCH");
    cmd = nth_op(mark, DMA_FETCH, 0);
    check(cmd.addr == 40'(desc_base_of[0]), "FETCH address is DESC_BASE + 64*index");
    check(cmd.nonsecure == 1'b1, "non-secure ring commands are non-secure");
    check(count_ops(mark, DMA_LOAD) == 3, "three LOADs for MODMUL");
    cmd = nth_op(mark, DMA_LOAD, 0);
    check(
        cmd.addr == 40'(desc.addr_a) && cmd.len == desc.len_a && cmd.base == WorkA &&
          cmd.words == 7'd16,
        "LOAD A fields");
    cmd = nth_op(mark, DMA_LOAD, 1);
    check(
        cmd.addr == 40'(desc.addr_b) && cmd.len == desc.len_b && cmd.base == WorkB &&
          cmd.words == 7'd16,
        "LOAD B fields");
    cmd = nth_op(mark, DMA_LOAD, 2);
    check(
        cmd.addr == 40'(desc.addr_n) && cmd.len == desc.len_n && cmd.base == WorkN &&
          cmd.words == 7'd16,
        "LOAD N fields");
    check(count_ops(mark, DMA_STORE) == 1, "one STORE");
    cmd = nth_op(mark, DMA_STORE, 0);
    check(
        cmd.addr == 40'(desc.addr_out) && cmd.len == desc.len_out && cmd.base == WorkOut &&
          cmd.words == 7'd16,
        "STORE fields");
    check(count_ops(mark, DMA_RECORD) == 1, "one RECORD");
    cmd = nth_op(mark, DMA_RECORD, 0);
    check(cmd.addr == 40'(cpl_base_of[0]), "RECORD address is CPL_BASE + 16*index");

    job = seq_job_log[seq_job_log.size()-1];
    check(
        job.opcode == OP_MODMUL && job.bits == 13'd1000 && job.words == 7'd16 &&
          job.slot == '0 && job.flags == '0,
        "sequencer job fields");

    expect_record(0, 0, ST_OK, 1'b1, 0, 0, 1);
    check(get_record(cpl_base_of[0]).products0 == 32'd1234, "record products0");
    check(get_record(cpl_base_of[0]).products1 == 32'd99, "record products1");

    rd_check(ring_reg(0, OffIrqStatus), 32'h1);
    idle_cycles(2);
    check(irq == 1'b1, "irq high with DONE enabled");
    rd_check(12'h00C, 32'h1);
    wr(ring_reg(0, OffIrqEnable), 32'h2);
    idle_cycles(2);
    check(irq == 1'b0, "irq low with DONE masked");
    rd_check(12'h00C, 32'h0);
    wr(ring_reg(0, OffIrqEnable), 32'h3);
    wr(ring_reg(0, OffIrqStatus), 32'h1);
    idle_cycles(2);
    check(irq == 1'b0, "irq low after W1C");
    rd_check(ring_reg(0, OffRingStatus), 32'h4);
  endtask

  task automatic test_exp_and_inv_loads();
    int mark;
    desc_t desc;
    dma_cmd_t cmd;
    job_t job;
    $display("test: MODEXP_PUB and MODINV loads");
    mark = log_mark();
    desc = modexp(2048, 65, 64'h40_0000);
    post(0, desc);
    doorbell(0);
    wait_cons(0, 2);
    wait_idle();
    check(count_ops(mark, DMA_LOAD) == 3, "three LOADs for MODEXP_PUB");
    cmd = nth_op(mark, DMA_LOAD, 1);
    check(cmd.base == WorkB && cmd.words == 7'd2 && cmd.len == 16'd9,
          "exponent LOAD uses ceil(ebits/64) words");
    job = seq_job_log[seq_job_log.size()-1];
    check(
        job.opcode == OP_MODEXP_PUB && job.ebits == 13'd65 && job.ewords == 7'd2 &&
          job.words == 7'd32,
        "MODEXP_PUB job fields");
    expect_record(0, 1, ST_OK, 1'b1, 0, 0, 1);

    mark = log_mark();
    desc = modinv(64, 64'h50_0000);
    post(0, desc);
    doorbell(0);
    wait_cons(0, 3);
    wait_idle();
    check(count_ops(mark, DMA_LOAD) == 2, "two LOADs for MODINV");
    check(nth_op(mark, DMA_LOAD, 0).base == WorkA, "MODINV loads A first");
    check(nth_op(mark, DMA_LOAD, 1).base == WorkN, "MODINV loads N second");
    expect_record(0, 2, ST_OK, 1'b1, 0, 0, 1);

    // the fourth job wraps the ring and flips the phase
    post(0, modmul(64, 64'h60_0000));
    doorbell(0);
    wait_cons(0, 0);
    expect_record(0, 3, ST_OK, 1'b1);
    post(0, modmul(64, 64'h60_0000));
    doorbell(0);
    wait_cons(0, 1);
    expect_record(0, 0, ST_OK, 1'b0);
    rd_check(ring_reg(0, OffRingStatus), 32'h0);
  endtask

  typedef struct {
    desc_t   desc;
    int      ring;
    status_e status;
    string   name;
  } reject_case_t;

  task automatic test_decode_rejects();
    reject_case_t cases[$];
    reject_case_t item;
    desc_t desc;
    int mark;
    int starts;
    $display("test: decode checks");

    // ring 1 non-secure, ring 2 secure, both with 1,024 entries
    ring_setup(1, 10, 1'b0);
    ring_setup(2, 10, 1'b1);

    desc = modmul(256, 64'h1000);
    desc.opcode = 8'h00;
    cases.push_back('{desc, 1, ST_BAD_OPCODE, "opcode 0"});
    desc = modmul(256, 64'h1000);
    desc.opcode = 8'h08;
    cases.push_back('{desc, 1, ST_BAD_OPCODE, "opcode 8"});
    desc = modmul(256, 64'h1000);
    desc.opcode = 8'h81;
    desc.flags = 8'hC0;
    cases.push_back('{desc, 1, ST_BAD_OPCODE, "opcode 0x81 before flags"});
    desc = modmul(256, 64'h1000);
    desc.flags = 8'h40;
    cases.push_back('{desc, 1, ST_BAD_FLAGS, "flags bit 6"});
    desc = modmul(256, 64'h1000);
    desc.flags = 8'h80;
    desc.bits = 13'd0;
    cases.push_back('{desc, 1, ST_BAD_FLAGS, "flags bit 7 before size"});
    desc = modmul(256, 64'h1000);
    desc.flags = 8'h3F;
    cases.push_back('{desc, 1, ST_OK, "known flags on MODMUL"});
    desc = '0;
    desc.opcode = OP_KEY_LOAD;
    cases.push_back('{desc, 1, ST_PRIVILEGE, "KEY_LOAD non-secure"});
    desc = '0;
    desc.opcode = OP_ZEROIZE;
    cases.push_back('{desc, 1, ST_PRIVILEGE, "ZEROIZE non-secure"});
    desc = '0;
    desc.opcode = OP_RSA_CRT_PRIV;
    desc.slot = 3'd3;
    cases.push_back('{desc, 1, ST_PRIVILEGE, "RSA_CRT_PRIV non-secure"});
    desc = '0;
    desc.opcode = OP_MODEXP_SEC;
    desc.flags = 8'h04;
    cases.push_back('{desc, 1, ST_PRIVILEGE, "MODEXP_SEC slot non-secure"});
    desc = '0;
    desc.opcode = OP_MODEXP_SEC;
    desc.flags = 8'h44;
    cases.push_back('{desc, 1, ST_BAD_FLAGS, "flags before privilege"});
    desc = '0;
    desc.opcode = OP_MODEXP_SEC;
    cases.push_back('{desc, 1, ST_UNSUPPORTED, "MODEXP_SEC without slot non-secure"});
    desc = '0;
    desc.opcode = OP_RSA_CRT_PRIV;
    desc.slot = 3'd5;
    cases.push_back('{desc, 2, ST_SLOT_EMPTY, "RSA_CRT_PRIV secure"});
    desc = '0;
    desc.opcode = OP_MODEXP_SEC;
    desc.flags = 8'h04;
    desc.slot = 3'd7;
    cases.push_back('{desc, 2, ST_SLOT_EMPTY, "MODEXP_SEC slot secure"});
    desc = '0;
    desc.opcode = OP_MODEXP_SEC;
    desc.flags = 8'h01;
    cases.push_back('{desc, 2, ST_UNSUPPORTED, "MODEXP_SEC without slot secure"});
    desc = '0;
    desc.opcode = OP_KEY_LOAD;
    cases.push_back('{desc, 2, ST_UNSUPPORTED, "KEY_LOAD secure"});
    desc = '0;
    desc.opcode = OP_ZEROIZE;
    desc.flags = 8'h08;
    cases.push_back('{desc, 2, ST_UNSUPPORTED, "ZEROIZE secure"});
    desc = modmul(256, 64'h1000);
    desc.bits = 13'd1;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "bits 1"});
    desc = modmul(4096, 64'h1000);
    desc.bits = 13'd4097;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "bits 4097"});
    desc = modmul(2, 64'h1000);
    cases.push_back('{desc, 1, ST_OK, "bits 2"});
    desc = modmul(4096, 64'h1000);
    cases.push_back('{desc, 2, ST_OK, "bits 4096"});
    desc = modexp(256, 0, 64'h1000);
    cases.push_back('{desc, 1, ST_BAD_SIZE, "ebits 0"});
    desc = modexp(256, 4097, 64'h1000);
    desc.len_b = 16'd1;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "ebits 4097"});
    desc = modexp(256, 4096, 64'h1000);
    cases.push_back('{desc, 1, ST_OK, "ebits 4096 above bits"});
    desc = modexp(256, 17, 64'h1000);
    desc.len_b = 16'd9;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "exponent above 8*ewords"});
    desc = modexp(256, 65, 64'h1000);
    desc.len_b = 16'd16;
    cases.push_back('{desc, 1, ST_OK, "exponent at 8*ewords"});
    desc = modmul(1000, 64'h1000);
    desc.len_a = 16'd129;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "len_a above 8*s"});
    desc = modmul(1000, 64'h1000);
    desc.len_a = 16'd128;
    desc.len_b = 16'd0;
    cases.push_back('{desc, 1, ST_OK, "len_a at 8*s, len_b 0"});
    desc = modmul(1000, 64'h1000);
    desc.len_b = 16'd129;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "MODMUL len_b above 8*s"});
    desc = modinv(1000, 64'h1000);
    cases.push_back('{desc, 1, ST_OK, "MODINV ignores B"});
    desc = modmul(1000, 64'h1000);
    desc.len_n = 16'd0;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "len_n 0"});
    desc = modmul(1000, 64'h1000);
    desc.len_n = 16'd129;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "len_n above 8*s"});
    desc = modmul(1000, 64'h1000);
    desc.len_out = 16'd124;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "len_out below ceil(bits/8)"});
    desc = modmul(1000, 64'h1000);
    desc.len_out = 16'd129;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "len_out above 8*s"});
    desc = modmul(1000, 64'h1000);
    desc.len_out = 16'd128;
    cases.push_back('{desc, 1, ST_OK, "len_out at 8*s"});
    desc = modmul(256, 64'h1000);
    desc.addr_a = 64'h100_0000_0000;
    cases.push_back('{desc, 1, ST_BAD_ADDRESS, "addr_a bit 40"});
    desc = modmul(256, 64'h1000);
    desc.addr_n = 64'h8000_0000_0000_0000;
    cases.push_back('{desc, 1, ST_BAD_ADDRESS, "addr_n bit 63"});
    desc = modmul(256, 64'h1000);
    desc.addr_out = 64'h100_0000_0000 - 64'd31;
    cases.push_back('{desc, 1, ST_BAD_ADDRESS, "output last byte above 2^40-1"});
    desc = modmul(256, 64'h1000);
    desc.addr_out = 64'h100_0000_0000 - 64'd32;
    cases.push_back('{desc, 1, ST_OK, "output ends at 2^40-1"});
    desc = modmul(256, 64'h1000);
    desc.addr_b = 64'hFF_FFFF_FFFF;
    desc.len_b = 16'd0;
    cases.push_back('{desc, 1, ST_OK, "empty operand at 2^40-1"});
    desc = modmul(256, 64'h1000);
    desc.addr_b = 64'hFF_FFFF_FFFF;
    desc.len_b = 16'd2;
    cases.push_back('{desc, 1, ST_BAD_ADDRESS, "operand B crosses 2^40"});
    desc = modmul(256, 64'h1000);
    desc.addr_a = 64'h100_0000_0000;
    desc.len_a = 16'd33;
    cases.push_back('{desc, 1, ST_BAD_SIZE, "size before address"});

    seq_status_plan = ST_OK;
    seq_cycles_plan = 5;
    ring_enable(1, 1'b0);
    ring_enable(2, 1'b1);
    foreach (cases[i]) begin
      item   = cases[i];
      mark   = log_mark();
      starts = seq_starts;
      post(item.ring, item.desc);
      doorbell(item.ring);
      wait_cons(item.ring, prod_shadow[item.ring]);
      wait_idle();
      expect_record(item.ring,
                    (prod_shadow[item.ring] + size_shadow[item.ring] - 1) % size_shadow[item.ring],
                    item.status, 1'b1);
      if (item.status != ST_OK) begin
        check(count_ops(mark, DMA_LOAD) == 0, {item.name, ": no LOAD after a reject"});
        check(count_ops(mark, DMA_STORE) == 0, {item.name, ": no STORE after a reject"});
        check(seq_starts == starts, {item.name, ": no sequencer start after a reject"});
      end else begin
        check(seq_starts == starts + 1, {item.name, ": sequencer started"});
      end
      check(nth_op(mark, DMA_FETCH, 0).nonsecure == (item.ring == 1), {item.name, ": FETCH security"
            });
      check(nth_op(mark, DMA_RECORD, 0).nonsecure == (item.ring == 1), {
            item.name, ": RECORD security"});
    end
    wr(ring_reg(1, OffCtrl), 32'h0);
    wr(ring_reg(2, OffCtrl), 32'h2);
  endtask

  task automatic test_round_robin();
    int mark;
    int order[$];
    int expected[8] = '{0, 1, 2, 3, 0, 1, 2, 3};
    $display("test: round robin");
    seq_status_plan = ST_OK;
    seq_cycles_plan = 30;
    for (int r = 0; r < NumRings; r++) begin
      ring_setup(r, 3, 1'b0);
      post(r, modmul(128, 64'h7000 + 64'(r) * 64'h10000));
      post(r, modmul(128, 64'h7000 + 64'(r) * 64'h10000));
      doorbell(r);
    end
    mark = log_mark();
    for (int r = 0; r < NumRings; r++) ring_enable(r, 1'b0);
    for (int r = 0; r < NumRings; r++) wait_cons(r, 2);
    wait_idle();
    for (int i = mark; i < cmd_log.size(); i++) begin
      if (cmd_log[i].cmd.op == DMA_FETCH) begin
        order.push_back(int'((cmd_log[i].cmd.addr - 40'(RingBase)) >> 20));
      end
    end
    check(order.size() == 8, $sformatf("eight fetches (saw %0d)", order.size()));
    foreach (order[i]) begin
      check(order[i] == expected[i], $sformatf(
            "fetch %0d from ring %0d, expected ring %0d", i, order[i], expected[i]));
    end
    for (int r = 0; r < NumRings; r++) begin
      expect_record(r, 0, ST_OK, 1'b1);
      expect_record(r, 1, ST_OK, 1'b1);
      wr(ring_reg(r, OffCtrl), 32'h0);
      wr(ring_reg(r, OffIrqStatus), 32'h3);
    end
  endtask

  task automatic test_bus_errors();
    int mark;
    int starts;
    desc_t desc;
    logic [31:0] data;
    $display("test: bus errors");
    ring_setup(0, 2, 1'b0);
    ring_enable(0, 1'b0);
    seq_status_plan = ST_OK;
    seq_cycles_plan = 10;

    // fetch
    fault.delete();
    fault[desc_base_of[0]] = RespSlverr;
    mark = log_mark();
    starts = seq_starts;
    post(0, modmul(256, 64'h9000));
    doorbell(0);
    wait_cons(0, 1);
    wait_idle();
    expect_record(0, 0, ST_BUS_ERROR, 1'b1, 1'b0, RespSlverr);
    check(count_ops(mark, DMA_LOAD) == 0 && seq_starts == starts, "fetch error runs nothing");

    // load B
    fault.delete();
    desc = modmul(256, 64'h9000);
    fault[desc.addr_b] = RespDecerr;
    mark = log_mark();
    post(0, desc);
    doorbell(0);
    wait_cons(0, 2);
    wait_idle();
    expect_record(0, 1, ST_BUS_ERROR, 1'b1, 1'b0, RespDecerr);
    check(count_ops(mark, DMA_LOAD) == 3, "every LOAD issued after a load error");
    check(count_ops(mark, DMA_STORE) == 0 && seq_starts == starts, "load error runs no compute");

    // store
    fault.delete();
    desc = modmul(256, 64'hA000);
    fault[desc.addr_out] = RespSlverr;
    seq_products0 = 32'd77;
    post(0, desc);
    doorbell(0);
    wait_cons(0, 3);
    wait_idle();
    expect_record(0, 2, ST_BUS_ERROR, 1'b1, 1'b1, RespSlverr);
    check(get_record(cpl_base_of[0] + 32).products0 == 32'd77, "store error keeps products");

    // sequencer status
    fault.delete();
    seq_status_plan = ST_EVEN_MODULUS;
    mark = log_mark();
    post(0, modmul(256, 64'hA000));
    doorbell(0);
    wait_cons(0, 0);
    wait_idle();
    expect_record(0, 3, ST_EVEN_MODULUS, 1'b1);
    check(count_ops(mark, DMA_STORE) == 0, "failed operand check stores nothing");
    seq_status_plan = ST_OK;

    // record write halts the ring
    wr(ring_reg(0, OffIrqStatus), 32'h3);
    fault[cpl_base_of[0]] = RespDecerr;
    post(0, modmul(256, 64'hB000));
    post(0, modmul(256, 64'hB000));
    doorbell(0);
    wait_cons(0, 1);
    idle_cycles(200);
    rd_check(ring_reg(0, OffCons), 32'd1);
    rd_check(ring_reg(0, OffIrqStatus), 32'h2);
    rd_check(ring_reg(0, OffCtrl), 32'h0);
    rd_check(ring_reg(0, OffRingStatus), 32'h2);
    idle_cycles(2);
    check(irq == 1'b1, "irq high on ERROR");
    fault.delete();
    ring_enable(0, 1'b0);
    rd(ring_reg(0, OffRingStatus), data);
    check(data[RingStatusHalted] == 1'b0, "setting ENABLE clears HALTED");
    wait_cons(0, 2);
    expect_record(0, 1, ST_OK, 1'b0);
    wr(ring_reg(0, OffIrqStatus), 32'h3);
    rd(ring_reg(0, OffIrqStatus), data);
    check(data == 32'h0, "W1C clears both bits");
  endtask

  // Starts one job on ring 0 and writes ABORT after a delay. Returns the status.
  task automatic abort_after(int delay, int seq_cycles, output status_e status);
    int index;
    int reqs;
    int mark;
    longint unsigned t_abort;
    logic early;
    logic [31:0] data;
    record_t rec;
    index = prod_shadow[0];
    reqs = sweep_reqs;
    seq_cycles_plan = seq_cycles;
    ring_enable(0, 1'b0);
    post(0, modmul(512, 64'hC000));
    doorbell(0);
    idle_cycles(delay);
    wr(ring_reg(0, OffAbort), 32'h1);
    t_abort = t_access;
    rd_check(ring_reg(0, OffCtrl), 32'h0);
    wait_cons(0, (index + 1) % size_shadow[0]);
    wait_idle();
    rec = get_record(cpl_base_of[0] + 16 * index);
    status = status_e'(rec.status);
    early = t_abort < t_aw;
    check(rec.index == 10'(index), "abort record index");
    if (early) begin
      check(status == ST_ABORTED, $sformatf(
            "abort at %0d before the commit point at %0d gives ABORTED (is %02h)",
            t_abort,
            t_aw,
            status
            ));
      check(sweep_reqs == reqs + 1, "one work sweep per abort");
    end else begin
      check(status == ST_OK, $sformatf(
            "abort at %0d after the commit point at %0d keeps OK (is %02h)", t_abort, t_aw, status
            ));
      check(sweep_reqs == reqs, "no sweep after the commit point");
    end
    rd(ring_reg(0, OffRingStatus), data);
    check(data == {29'b0, rec.phase ^ (index == size_shadow[0] - 1), 2'b00}, $sformatf(
          "RING_STATUS %0h after the aborted job", data));

    // a later descriptor waits until the ring is enabled again
    mark = log_mark();
    post(0, modmul(64, 64'hD000));
    doorbell(0);
    idle_cycles(50);
    check(count_ops(mark, DMA_FETCH) == 0, "no fetch from a ring disabled by ABORT");
    ring_enable(0, 1'b0);
    wait_cons(0, prod_shadow[0]);
    wait_idle();
    wr(ring_reg(0, OffCtrl), 32'h0);
  endtask

  task automatic test_abort();
    status_e status;
    int aborted;
    int completed;
    int aborts;
    $display("test: abort");
    ring_setup(0, 4, 1'b0);
    seq_status_plan = ST_OK;

    // abort in the sequencer
    aborts = seq_aborts;
    abort_after(120, 400, status);
    check(status == ST_ABORTED, "abort during compute gives ABORTED");
    check(seq_aborts == aborts + 1, "sequencer saw the abort");
    expect_record(0, 0, ST_ABORTED, 1'b1);

    // abort during the fetch
    abort_after(2, 400, status);
    check(status == ST_ABORTED, "abort during the fetch gives ABORTED");

    // sweep over the whole job
    aborted   = 0;
    completed = 0;
    for (int delay = 0; delay < 120; delay++) begin
      abort_after(delay, 20, status);
      if (status == ST_ABORTED) aborted++;
      else completed++;
    end
    $display("  abort sweep: %0d aborted, %0d completed", aborted, completed);
    check(aborted > 0 && completed > 0, "abort sweep covers both sides of the commit point");
  endtask

  task automatic test_nonsecure_summary();
    logic [31:0] data;
    int mark;
    $display("test: IRQ_SUMMARY and non-secure rings");
    for (int r = 0; r < NumRings; r++) wr(ring_reg(r, OffIrqStatus), 32'h3);
    ring_setup(1, 2, 1'b0, 1'b1);
    ring_setup(2, 2, 1'b1);
    ring_enable(1, 1'b0, 1'b1);
    ring_enable(2, 1'b1);
    seq_cycles_plan = 5;
    mark = log_mark();
    post(1, modmul(64, 64'h1000));
    doorbell(1, 1'b1);
    wait_cons(1, 1, 1'b1);
    wait_idle();
    check(cmd_log.size() - mark == 6, "six commands for a MODMUL job");
    for (int i = mark; i < cmd_log.size(); i++) begin
      check(cmd_log[i].cmd.nonsecure == 1'b1, "non-secure ring commands carry AxPROT[1]");
    end
    mark = log_mark();
    post(2, modmul(64, 64'h1000));
    doorbell(2);
    wait_cons(2, 1);
    wait_idle();
    check(cmd_log.size() - mark == 6, "six commands for a MODMUL job");
    for (int i = mark; i < cmd_log.size(); i++) begin
      check(cmd_log[i].cmd.nonsecure == 1'b0, "secure ring commands are secure");
    end
    rd_check(12'h00C, 32'h6);
    rd_check(12'h00C, 32'h2, 1'b1);
    wr(ring_reg(1, OffIrqStatus), 32'h1, 1'b1);
    wr(ring_reg(2, OffIrqStatus), 32'h1);
    rd(12'h00C, data);
    check(data == 32'h0, "IRQ_SUMMARY clear");
    wr(ring_reg(1, OffCtrl), 32'h0, 1'b1);
    wr(ring_reg(2, OffCtrl), 32'h2);
  endtask

  task automatic test_abort_doorbell();
    int mark;
    int dropped;
    int reqs;
    logic [31:0] data;
    $display("test: doorbell during an abort");
    ring_setup(3, 3, 1'b0);
    ring_enable(3, 1'b0);
    seq_cycles_plan = 300;
    dropped = dma_dropped;
    post(3, modexp(4096, 4096, 64'h2_0000));
    doorbell(3);
    rd(12'h008, data);
    check(data == 32'hE, $sformatf("STATUS %0h during a ring 3 job", data));
    while (!(dma_queue.size() != 0 && dma_queue[0].cmd.op == DMA_LOAD)) @(posedge clk);
    reqs = sweep_reqs;
    wr(ring_reg(3, OffAbort), 32'h1);
    wr(ring_reg(3, OffAbort), 32'h1);
    mark = log_mark();
    post(3, modmul(64, 64'h1000));
    doorbell(3);
    rd_check(ring_reg(3, OffProd), 32'd2);
    rd_check(ring_reg(3, OffRingStatus), 32'h5);
    wait_cons(3, 1);
    wait_idle();
    expect_record(3, 0, ST_ABORTED, 1'b1);
    check(count_ops(mark, DMA_FETCH) == 0, "no fetch after the abort");
    rd_check(ring_reg(3, OffProd), 32'd2);
    rd_check(ring_reg(3, OffCtrl), 32'd0);
    check(dma_dropped > dropped, "the DMA dropped queued commands on abort");
    check(sweep_reqs == reqs + 1, "a second ABORT write adds no sweep");
    ring_enable(3, 1'b0);
    wait_cons(3, 2);
    expect_record(3, 1, ST_OK, 1'b1);
    wr(ring_reg(3, OffCtrl), 32'h0);
  endtask

  task automatic test_reset_mid_job();
    logic [31:0] data;
    logic error;
    int mark;
    $display("test: reset during a job");
    ring_setup(0, 2, 1'b0);
    ring_enable(0, 1'b0);
    seq_cycles_plan = 500;
    post(0, modmul(256, 64'h1000));
    doorbell(0);
    idle_cycles(60);
    check(u_host.job_active, "job running before reset");
    mark = log_mark();
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b1;
    paddr   = 12'h000;
    pwrite  = 1'b0;
    @(posedge clk);
    check(!pready, "pready low in reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    idle_cycles(3);
    check(!dma.cmd_valid && !seq.start && !sweep.req && !irq, "outputs quiet in reset");

    // setup phase in the last reset cycle, access phase in the first cycle after it
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ring_reg(0, OffCtrl);
    pprot   = 3'b000;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && prdata == 32'h0, "access in the first cycle after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(ring_reg(0, OffCons), 32'h0);
    rd_check(ring_reg(0, OffSize), 32'h2);
    rd_check(12'h008, 32'h1);
    idle_cycles(100);
    check(count_ops(mark, DMA_RECORD) == 0, "a reset drops the job without a record");
  endtask

  // MAIN
  initial begin
    errors = 0;
    checks = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    seq_status_plan = ST_OK;
    seq_cycles_plan = 10;
    seq_products0 = '0;
    seq_products1 = '0;
    seq_starts = 0;
    seq_aborts = 0;
    sweep_reqs = 0;
    dma_dropped = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_register_rules();
    test_single_job();
    test_exp_and_inv_loads();
    test_decode_rejects();
    test_round_robin();
    test_bus_errors();
    test_abort();
    test_nonsecure_summary();
    test_abort_doorbell();
    test_reset_mid_job();

    $display("%0d checks, %0d failures", checks, errors);
    if (errors == 0) $display("PASS rpk_host_tb");
    else $display("FAIL rpk_host_tb");
    $finish;
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
