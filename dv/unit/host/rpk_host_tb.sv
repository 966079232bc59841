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
  localparam int unsigned SlotSweepCycles = 128;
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
  rpk_key_if key ();
  rpk_pwr_if pwr ();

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
      .sweep  (sweep.host),
      .key    (key.host),
      .pwr    (pwr.host)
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
      end else if (seq.abort && !seq.done) begin
        seq.done   <= 1'b1;
        seq.status <= ST_ABORTED;
        seq_aborts++;
      end
    end
  end

  // SWEEP MODEL
  // Every request is logged with the cycle in which busy falls again.
  typedef struct {
    sweep_e          kind;
    logic [2:0]      slot;
    longint unsigned req;
    longint unsigned ended;
  } sweep_log_t;

  int sweep_count;
  int sweep_reqs;
  int work_sweep_cycles;
  int slot_sweep_cycles;
  int all_sweep_cycles;
  sweep_log_t sweep_log[$];

  assign sweep.busy = sweep_count != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_count     <= BootSweepCycles;
      sweep.boot_done <= 1'b0;
    end else begin
      if (sweep_count == 1 && !sweep.boot_done) sweep.boot_done <= 1'b1;
      if (sweep_count == 1 && sweep_log.size() != 0) sweep_log[sweep_log.size()-1].ended = cyc + 1;
      if (sweep.req) begin
        unique case (sweep.kind)
          SWEEP_WORK: sweep_count <= work_sweep_cycles;
          SWEEP_SLOT: sweep_count <= slot_sweep_cycles;
          default:    sweep_count <= all_sweep_cycles;
        endcase
        sweep_log.push_back('{sweep.kind, sweep.slot, cyc, 0});
        sweep_reqs++;
      end else if (sweep_count != 0) begin
        sweep_count <= sweep_count - 1;
      end
    end
  end

  // KEY PORT MODEL
  // A load ends after a planned number of cycles with the planned outcome, or
  // a few cycles after abort. The result fields carry noise outside done.
  typedef struct {
    logic [2:0]      slot;
    key_type_e       kind;
    logic [6:0]      words;
    logic            prime;
    longint unsigned cycle;
  } key_log_t;

  logic key_plan_ok;
  logic [KeyEbitsW-1:0] key_plan_ebits;
  int key_plan_cycles;
  int key_count;
  int key_abort_count;
  int key_aborts;
  logic key_busy_q;
  key_log_t key_log[$];

  assign key.busy = key_busy_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_busy_q <= 1'b0;
      key.done   <= 1'b0;
      key.ok     <= 1'b0;
      key.ebits  <= '0;
    end else begin
      key.done  <= 1'b0;
      key.ok    <= 1'($urandom);
      key.ebits <= KeyEbitsW'($urandom);
      if (key.start) begin
        check(!key_busy_q, "key start while the key port is busy");
        key_busy_q      <= 1'b1;
        key_count       <= key_plan_cycles;
        key_abort_count <= 3;
        key_log.push_back('{key.slot, key.kind, key.words, key.prime, cyc});
      end else if (key_busy_q) begin
        if (key.abort) begin
          if (key_abort_count == 0) begin
            key_busy_q <= 1'b0;
            key.done   <= 1'b1;
            key.ok     <= 1'b0;
            key_aborts++;
          end else begin
            key_abort_count <= key_abort_count - 1;
          end
        end else if (key_count == 0) begin
          key_busy_q <= 1'b0;
          key.done   <= 1'b1;
          key.ok     <= key_plan_ok;
          key.ebits  <= key_plan_ebits;
        end else begin
          key_count <= key_count - 1;
        end
      end
    end
  end

  // POWER CONTROL
  logic hold;

  assign pwr.hold = hold;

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
    rd(12'h014, data, 0, 1);
    rd(12'h01C, data, 0, 1);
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
    check(cmd.len == 16'd64, "FETCH of 64 bytes");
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
    check(cmd.len == 16'd16, "RECORD of 16 bytes");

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
    cases.push_back('{desc, 1, ST_BAD_SIZE, "MODEXP_SEC without slot non-secure"});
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
    cases.push_back('{desc, 2, ST_BAD_FLAGS, "MODEXP_SEC BLIND without slot secure"});
    desc = '0;
    desc.opcode = OP_KEY_LOAD;
    cases.push_back('{desc, 2, ST_BAD_SIZE, "KEY_LOAD secure bits 0"});
    desc = '0;
    desc.opcode = OP_ZEROIZE;
    desc.flags = 8'h08;
    cases.push_back('{desc, 2, ST_OK, "ZEROIZE ALL secure"});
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
      end else if (item.desc.opcode == OP_ZEROIZE) begin
        check(seq_starts == starts && count_ops(mark, DMA_LOAD) == 0, {
              item.name, ": ZEROIZE runs no load and no sequencer"});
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
      check(sweep_log[sweep_log.size()-1].kind == SWEEP_WORK, "an abort sweeps the working half");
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

  // SPECIFICATION MODEL
  // Slot state and decode statuses as the interface note gives them. The
  // model is updated by the outcomes it predicts, never by the design.
  typedef struct {
    logic            full;
    logic            rsa;
    int              words;
    logic            prime;
    logic [KeyEbitsW-1:0] ebits;
  } slot_model_t;

  slot_model_t slot_model[NumSlots];

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic logic spec_span_bad(longint unsigned addr, int len);
    if (addr >> 40 != 0) return 1'b1;
    return (addr + 64'(len)) > (64'd1 << 40);
  endfunction

  function automatic status_e spec_status(desc_t desc, logic nonsecure);
    logic [7:0] op;
    logic [7:0] flags;
    logic named;
    logic exp_in_memory;
    logic uses_a;
    logic uses_b;
    logic uses_n;
    int s;
    int min_bits;
    int limit_b;
    slot_model_t slot;
    int bits;
    int ebits;
    int len_a;
    int len_b;
    int len_n;
    int len_out;
    bits = int'(desc.bits);
    ebits = int'(desc.ebits);
    len_a = int'(desc.len_a);
    len_b = int'(desc.len_b);
    len_n = int'(desc.len_n);
    len_out = int'(desc.len_out);
    op = desc.opcode;
    flags = desc.flags;
    if (op < 8'd1 || op > 8'd7) return ST_BAD_OPCODE;
    if (flags[7:6] != 0) return ST_BAD_FLAGS;
    if (op == OP_MODEXP_SEC && flags[FlagBlind] && !flags[FlagSlotExp]) return ST_BAD_FLAGS;
    named = op == OP_RSA_CRT_PRIV || (op == OP_MODEXP_SEC && flags[FlagSlotExp]);
    if (nonsecure && (op == OP_KEY_LOAD || op == OP_ZEROIZE || named)) return ST_PRIVILEGE;
    s = ceil_div(bits, 64);
    if (named) begin
      slot = slot_model[desc.slot];
      if (!slot.full) return ST_SLOT_EMPTY;
      if (op == OP_RSA_CRT_PRIV && !slot.rsa) return ST_SLOT_MISMATCH;
      if (op == OP_MODEXP_SEC && slot.rsa) return ST_SLOT_MISMATCH;
      if (slot.words != s) return ST_SLOT_MISMATCH;
      if (op == OP_MODEXP_SEC && flags[FlagBlind] && !slot.prime) return ST_SLOT_MISMATCH;
    end
    if (op != OP_ZEROIZE) begin
      min_bits = (op == OP_KEY_LOAD && !flags[FlagKeyExp]) ? 128 : 2;
      if (bits < min_bits || bits > 4096) return ST_BAD_SIZE;
    end
    exp_in_memory = op == OP_MODEXP_PUB || (op == OP_MODEXP_SEC && !flags[FlagSlotExp]);
    if (exp_in_memory && (ebits < 1 || ebits > 4096)) return ST_BAD_SIZE;
    if (op == OP_MODEXP_SEC && flags[FlagSlotExp] && ebits != 0) return ST_BAD_SIZE;
    uses_a = op inside {OP_MODMUL, OP_MODEXP_PUB, OP_MODEXP_SEC, OP_RSA_CRT_PRIV, OP_MODINV};
    uses_b = op == OP_MODMUL || exp_in_memory;
    uses_n = uses_b || op == OP_MODINV;
    limit_b = (op == OP_MODMUL) ? 8 * s : 8 * ceil_div(ebits, 64);
    if (uses_a && len_a > 8 * s) return ST_BAD_SIZE;
    if (uses_b && len_b > limit_b) return ST_BAD_SIZE;
    if (uses_n && (len_n == 0 || len_n > 8 * s)) return ST_BAD_SIZE;
    if (uses_a && (len_out < ceil_div(bits, 8) || len_out > 8 * s))
      return ST_BAD_SIZE;
    if (named && len_out != 8 * slot.words) return ST_BAD_SIZE;
    if (uses_a && spec_span_bad(desc.addr_a, len_a)) return ST_BAD_ADDRESS;
    if (uses_b && spec_span_bad(desc.addr_b, len_b)) return ST_BAD_ADDRESS;
    if (uses_n && spec_span_bad(desc.addr_n, len_n)) return ST_BAD_ADDRESS;
    if (uses_a && spec_span_bad(desc.addr_out, len_out)) return ST_BAD_ADDRESS;
    return ST_OK;
  endfunction

  // JOB RUNNER
  // Runs one descriptor on a ring and checks everything the specification
  // says about its commands, key port use, sweeps and record.
  typedef struct {
    status_e seq_status;  // sequencer outcome of a compute job
    logic    key_ok;  // key port outcome of a KEY_LOAD
    logic [KeyEbitsW-1:0] key_ebits;
  } job_plan_t;

  int job_runs;

  task automatic run_job(int ring, desc_t desc, job_plan_t plan, output status_e got,
                         input string name = "");
    int mark;
    int starts;
    int sweeps;
    int keys;
    int index;
    logic nonsecure;
    status_e decoded;
    status_e expected;
    logic [7:0] op;
    logic secret;
    logic compute;
    int s;
    int h;
    dma_cmd_t cmd;
    record_t rec;
    longint unsigned record_cycle;
    job_t job;

    op = desc.opcode;
    nonsecure = !(ring == 2);
    decoded = spec_status(desc, nonsecure);
    secret = op == OP_MODEXP_SEC || op == OP_RSA_CRT_PRIV;
    compute = secret || op inside {OP_MODMUL, OP_MODEXP_PUB, OP_MODINV};
    s = ceil_div(int'(desc.bits), 64);
    h = ceil_div(s, 2);
    expected = decoded;
    if (decoded == ST_OK) begin
      if (compute) expected = plan.seq_status;
      if (op == OP_KEY_LOAD && !plan.key_ok) expected = ST_KEY_FORMAT;
    end
    seq_status_plan = plan.seq_status;
    key_plan_ok = plan.key_ok;
    key_plan_ebits = plan.key_ebits;

    mark = log_mark();
    starts = seq_starts;
    sweeps = sweep_log.size();
    keys = key_log.size();
    index = prod_shadow[ring];
    post(ring, desc);
    doorbell(ring);
    wait_cons(ring, prod_shadow[ring]);
    wait_idle();
    job_runs++;

    rec = get_record(cpl_base_of[ring] + 16 * index);
    got = status_e'(rec.status);
    check(got == expected, $sformatf("%s: status %02h, expected %02h (decode %02h)", name, got,
                                     expected, decoded));
    check(count_ops(mark, DMA_FETCH) == 1 && count_ops(mark, DMA_RECORD) == 1, {
          name, ": one FETCH and one RECORD"});
    record_cycle = 0;
    for (int i = mark; i < cmd_log.size(); i++) begin
      if (cmd_log[i].cmd.op == DMA_RECORD) record_cycle = cmd_log[i].cycle;
    end

    // rejected at decode
    if (decoded != ST_OK) begin
      check(count_ops(mark, DMA_LOAD) == 0 && count_ops(mark, DMA_STORE) == 0, {
            name, ": no LOAD or STORE after a reject"});
      check(seq_starts == starts, {name, ": no sequencer start after a reject"});
      check(key_log.size() == keys, {name, ": no key port start after a reject"});
      check(sweep_log.size() == sweeps, {name, ": no sweep after a reject"});
      check(rec.products0 == 0 && rec.products1 == 0, {name, ": zero products after a reject"});
      return;
    end

    // key port use
    if (op == OP_KEY_LOAD) begin
      check(key_log.size() == keys + 1, {name, ": one key port start"});
      if (key_log.size() == keys + 1) begin
        check(key_log[keys].slot == desc.slot && key_log[keys].words == 7'(s) &&
                  key_log[keys].kind == (desc.flags[FlagKeyExp] ? KEY_EXP : KEY_RSA) &&
                  key_log[keys].prime == (desc.flags[FlagKeyExp] && desc.flags[FlagPrime]), {
              name, ": key port slot, kind, words and prime"});
      end
    end else begin
      check(key_log.size() == keys, {name, ": key port started only by KEY_LOAD"});
    end

    // operand commands
    if (compute) begin
      check(seq_starts == starts + 1, {name, ": sequencer started"});
      job = seq_job_log[seq_job_log.size()-1];
      check(job.opcode == opcode_e'(desc.opcode) && job.flags == desc.flags &&
                job.slot == desc.slot && job.bits == desc.bits && job.words == 7'(s), {
            name, ": job fields"});
      if (op == OP_RSA_CRT_PRIV) begin
        check(job.key_ebits == slot_model[desc.slot].ebits, $sformatf(
              "%s: key_ebits %0d, expected the slot's %0d", name, job.key_ebits,
              slot_model[desc.slot].ebits));
      end
      if (op == OP_MODINV) begin
        check(count_ops(mark, DMA_LOAD) == 2, {name, ": MODINV loads A and N"});
      end else if (op == OP_RSA_CRT_PRIV || (op == OP_MODEXP_SEC && desc.flags[FlagSlotExp])) begin
        check(count_ops(mark, DMA_LOAD) == 1, {name, ": a slot job loads A only"});
        cmd = nth_op(mark, DMA_LOAD, 0);
        check(cmd.base == WorkA && cmd.addr == 40'(desc.addr_a) && cmd.len == desc.len_a, {
              name, ": LOAD A fields"});
        check(cmd.words == 7'((op == OP_RSA_CRT_PRIV) ? 2 * h : s), $sformatf(
              "%s: LOAD A zero-fills %0d words", name, cmd.words));
      end else begin
        check(count_ops(mark, DMA_LOAD) == 3, {name, ": A, B and N loaded"});
        cmd = nth_op(mark, DMA_LOAD, 1);
        check(cmd.base == WorkB && cmd.words == 7'(
              (op == OP_MODMUL) ? s : ceil_div(int'(desc.ebits), 64)), {name, ": LOAD B words"});
      end
      check(count_ops(mark, DMA_STORE) == ((plan.seq_status == ST_OK) ? 1 : 0), {
            name, ": STORE only on OK"});
    end else begin
      check(count_ops(mark, DMA_LOAD) == 0 && count_ops(mark, DMA_STORE) == 0, {
            name, ": no operand traffic"});
      check(seq_starts == starts, {name, ": no sequencer start"});
      check(rec.products0 == 0 && rec.products1 == 0, {name, ": zero products"});
    end

    // sweeps, each ended before the record was sent
    if (secret) begin
      check(sweep_log.size() == sweeps + 1 && sweep_log[sweeps].kind == SWEEP_WORK, {
            name, ": one work sweep"});
    end else if (op == OP_ZEROIZE) begin
      check(sweep_log.size() == sweeps + 1, {name, ": one vault sweep"});
      if (sweep_log.size() == sweeps + 1) begin
        if (desc.flags[FlagAll]) check(sweep_log[sweeps].kind == SWEEP_ALL, {name, ": SWEEP_ALL"});
        else
          check(sweep_log[sweeps].kind == SWEEP_SLOT && sweep_log[sweeps].slot == desc.slot, {
                name, ": SWEEP_SLOT of the named slot"});
      end
    end else if (op == OP_KEY_LOAD && !plan.key_ok) begin
      check(sweep_log.size() == sweeps + 1 && sweep_log[sweeps].kind == SWEEP_SLOT &&
                sweep_log[sweeps].slot == desc.slot, {name, ": KEY_FORMAT sweeps the slot"});
    end else begin
      check(sweep_log.size() == sweeps, {name, ": no sweep"});
    end
    for (int i = sweeps; i < sweep_log.size(); i++) begin
      check(sweep_log[i].ended != 0 && sweep_log[i].ended <= record_cycle, $sformatf(
            "%s: sweep ended at %0d, record sent at %0d", name, sweep_log[i].ended, record_cycle));
    end

    // slot state
    if (op == OP_KEY_LOAD) begin
      slot_model[desc.slot].full = plan.key_ok;
      slot_model[desc.slot].rsa = !desc.flags[FlagKeyExp];
      slot_model[desc.slot].words = s;
      slot_model[desc.slot].prime = desc.flags[FlagKeyExp] && desc.flags[FlagPrime];
      slot_model[desc.slot].ebits = desc.flags[FlagKeyExp] ? '0 : plan.key_ebits;
    end
    if (op == OP_ZEROIZE) begin
      for (int k = 0; k < NumSlots; k++) begin
        if (desc.flags[FlagAll] || k == int'(desc.slot)) slot_model[k].full = 1'b0;
      end
    end
  endtask

  function automatic desc_t key_load(int slot, int bits, logic exp_key, logic prime);
    desc_t desc;
    desc = '0;
    desc.opcode = OP_KEY_LOAD;
    desc.slot = 3'(slot);
    desc.bits = 13'(bits);
    desc.flags[FlagKeyExp] = exp_key;
    desc.flags[FlagPrime] = prime;
    desc.addr_a = 64'hFFFF_0000_0000_0000;  // unused, must not be checked
    return desc;
  endfunction

  function automatic desc_t zeroize(int slot, logic all);
    desc_t desc;
    desc = '0;
    desc.opcode = OP_ZEROIZE;
    desc.slot = 3'(slot);
    desc.flags[FlagAll] = all;
    desc.bits = 13'h1FFF;  // unused, must not be checked
    return desc;
  endfunction

  function automatic desc_t secret_slot(logic [7:0] opcode, int slot, int bits, logic [7:0] flags,
                                        longint unsigned data);
    desc_t desc;
    desc = modmul(bits, data);
    desc.opcode = opcode;
    desc.slot = 3'(slot);
    desc.flags = flags;
    desc.len_out = 16'(8 * ceil_div(bits, 64));
    desc.len_b = 16'hFFFF;  // unused, must not be checked
    desc.addr_b = 64'hFFFF_FFFF_FFFF_FFFF;
    desc.len_n = 16'd0;
    desc.addr_n = 64'hFFFF_FFFF_FFFF_FFFF;
    return desc;
  endfunction

  function automatic job_plan_t plan_of(status_e seq_status, logic key_ok = 1,
                                        int key_ebits = 17);
    job_plan_t plan;
    plan.seq_status = seq_status;
    plan.key_ok = key_ok;
    plan.key_ebits = KeyEbitsW'(key_ebits);
    return plan;
  endfunction

  // BASELINE SLOTS
  // slot 1 RSA-2048 with a 17-bit e, slot 2 EXP s = 4, slot 3 prime EXP
  // s = 4, slot 4 RSA-128 with a 2-bit e, the others empty
  typedef struct {
    logic full;
    int   bits;
    logic exp_key;
    logic prime;
    int   ebits;
  } slot_setup_t;

  slot_setup_t baseline[NumSlots];

  task automatic restore_slots();
    status_e got;
    for (int k = 0; k < NumSlots; k++) begin
      if (!baseline[k].full && slot_model[k].full) begin
        run_job(2, zeroize(k, 0), plan_of(ST_OK), got, $sformatf("restore: empty slot %0d", k));
      end else if (baseline[k].full && (!slot_model[k].full ||
                   slot_model[k].words != ceil_div(baseline[k].bits, 64) ||
                   slot_model[k].rsa == baseline[k].exp_key ||
                   slot_model[k].prime != baseline[k].prime ||
                   (!baseline[k].exp_key && slot_model[k].ebits != 7'(baseline[k].ebits)))) begin
        run_job(2, key_load(k, baseline[k].bits, baseline[k].exp_key, baseline[k].prime),
                plan_of(ST_OK, 1, baseline[k].ebits), got, $sformatf("restore: load slot %0d", k));
      end
    end
  endtask

  task automatic fast_sweeps();
    work_sweep_cycles = 40;
    slot_sweep_cycles = 12;
    all_sweep_cycles  = 60;
  endtask

  task automatic real_sweeps();
    work_sweep_cycles = WorkSweepCycles;
    slot_sweep_cycles = SlotSweepCycles;
    all_sweep_cycles  = WorkSweepCycles;
  endtask

  task automatic secure_rings_setup();
    ring_setup(1, 10, 1'b0);
    ring_setup(2, 10, 1'b1);
    ring_enable(1, 1'b0);
    ring_enable(2, 1'b1);
  endtask

  task automatic secure_rings_off();
    wr(ring_reg(1, OffCtrl), 32'h0);
    wr(ring_reg(2, OffCtrl), 32'h2);
    wr(ring_reg(1, OffIrqStatus), 32'h3);
    wr(ring_reg(2, OffIrqStatus), 32'h3);
  endtask

  task automatic test_entropy_timeout();
    logic [31:0] data;
    logic error;
    $display("test: ENTROPY_TIMEOUT register");
    rd_check(12'h010, 32'h0);
    rd_check(12'h010, 32'h0, 1'b1);
    wr(12'h010, 32'h1234_5678, 1'b1, 1'b1);
    rd_check(12'h010, 32'h0);
    wr(12'h010, 32'hDEAD_BEEF);
    rd_check(12'h010, 32'hDEAD_BEEF);
    rd_check(12'h010, 32'hDEAD_BEEF, 1'b1);
    apb(1'b1, 12'h010, 32'h1, 1'b0, 4'b1110, data, error);
    check(error, "partial strobe write of ENTROPY_TIMEOUT gives pslverr");
    rd_check(12'h010, 32'hDEAD_BEEF);
    wr(12'h012, 32'h0, 1'b0, 1'b1);
    rd_check(12'h010, 32'hDEAD_BEEF);

    // the job keeps the value it started with
    ring_setup(0, 2, 1'b0);
    ring_enable(0, 1'b0);
    wr(12'h010, 32'd5000);
    seq_status_plan = ST_OK;
    seq_cycles_plan = 300;
    post(0, modmul(256, 64'h3_0000));
    doorbell(0);
    while (!seq_running) @(posedge clk);
    check(seq.trng_timeout == 32'd5000, $sformatf(
          "job.trng_timeout %0d at start, expected 5000", seq.trng_timeout));
    wr(12'h010, 32'd7);
    rd_check(12'h010, 32'd7);
    idle_cycles(20);
    check(seq_running && seq.trng_timeout == 32'd5000, "job.trng_timeout held for the job");
    wait_cons(0, 1);
    wait_idle();
    post(0, modmul(256, 64'h3_0000));
    doorbell(0);
    while (!seq_running) @(posedge clk);
    check(seq.trng_timeout == 32'd7, "the next job takes the new value");
    wait_cons(0, 2);
    wait_idle();
    wr(ring_reg(0, OffCtrl), 32'h0);
    wr(12'h010, 32'h0);
  endtask

  task automatic test_key_load();
    status_e got;
    int aborts;
    int sweeps;
    int index;
    record_t rec;
    $display("test: KEY_LOAD and ZEROIZE");
    secure_rings_setup();
    real_sweeps();
    key_plan_cycles = 60;

    // loads
    run_job(2, key_load(1, 2048, 0, 0), plan_of(ST_OK, 1, 17), got, "KEY_LOAD RSA-2048");
    run_job(2, key_load(3, 200, 1, 1), plan_of(ST_OK, 1, 5), got, "KEY_LOAD prime EXP");
    run_job(2, key_load(2, 256, 1, 0), plan_of(ST_OK), got, "KEY_LOAD EXP");
    run_job(2, key_load(4, 128, 0, 1), plan_of(ST_OK, 1, 2), got, "KEY_LOAD RSA-128, PRIME ignored");
    run_job(2, key_load(5, 127, 0, 0), plan_of(ST_OK), got, "KEY_LOAD RSA-127");
    run_job(2, key_load(5, 4097, 1, 0), plan_of(ST_OK), got, "KEY_LOAD EXP 4097");
    run_job(2, key_load(5, 2, 1, 0), plan_of(ST_OK), got, "KEY_LOAD EXP 2 bits");
    run_job(1, key_load(6, 2048, 0, 0), plan_of(ST_OK), got, "KEY_LOAD non-secure");
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 1, 2048, 8'h03, 64'h10_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV on the loaded slot");
    run_job(2, secret_slot(OP_MODEXP_SEC, 3, 200, 8'h05, 64'h10_0000), plan_of(ST_OK), got,
            "MODEXP_SEC BLIND on the prime slot");

    // a failed load empties the slot after a slot sweep
    run_job(2, key_load(1, 2048, 0, 0), plan_of(ST_OK, 0), got, "KEY_LOAD format error");
    check(got == ST_KEY_FORMAT, "KEY_FORMAT record");
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 1, 2048, 8'h00, 64'h10_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV after KEY_FORMAT");
    check(got == ST_SLOT_EMPTY, "slot empty after KEY_FORMAT");

    // a load into a full slot replaces its key
    run_job(2, key_load(2, 1024, 0, 0), plan_of(ST_OK, 1, 64), got, "KEY_LOAD RSA over EXP");
    run_job(2, secret_slot(OP_MODEXP_SEC, 2, 256, 8'h04, 64'h10_0000), plan_of(ST_OK), got,
            "MODEXP_SEC on a replaced slot");
    check(got == ST_SLOT_MISMATCH, "replaced slot has the new type");
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 2, 1024, 8'h00, 64'h10_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV on the replaced slot");

    // abort during the key stream
    index = prod_shadow[2];
    aborts = key_aborts;
    sweeps = sweep_log.size();
    key_plan_cycles = 400;
    key_plan_ok = 1'b1;
    post(2, key_load(3, 512, 1, 1));
    doorbell(2);
    while (!key.busy) @(posedge clk);
    idle_cycles(30);
    wr(ring_reg(2, OffAbort), 32'h1);
    wait_cons(2, prod_shadow[2]);
    wait_idle();
    rec = get_record(cpl_base_of[2] + 16 * index);
    check(rec.status == ST_ABORTED, "KEY_LOAD abort gives ABORTED");
    check(rec.products0 == 0 && rec.products1 == 0, "KEY_LOAD abort carries zero products");
    check(key_aborts == aborts + 1, "the key port saw the abort");
    check(sweep_log.size() == sweeps + 2 && sweep_log[sweeps].kind == SWEEP_SLOT &&
              sweep_log[sweeps].slot == 3'd3 && sweep_log[sweeps+1].kind == SWEEP_WORK,
          "aborted KEY_LOAD sweeps its slot, then the working half");
    slot_model[3].full = 1'b0;
    ring_enable(2, 1'b1);
    key_plan_cycles = 60;
    run_job(2, secret_slot(OP_MODEXP_SEC, 3, 200, 8'h04, 64'h10_0000), plan_of(ST_OK), got,
            "MODEXP_SEC after an aborted KEY_LOAD");
    check(got == ST_SLOT_EMPTY, "an aborted KEY_LOAD leaves the slot empty");

    // abort after a good load, before the record's commit point
    index = prod_shadow[2];
    sweeps = sweep_log.size();
    key_plan_cycles = 20;
    key_plan_ok = 1'b1;
    key_plan_ebits = 7'd3;
    post(2, key_load(0, 256, 0, 0));
    doorbell(2);
    while (!(key.done && key.ok)) @(posedge clk);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = ring_reg(2, OffAbort);
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    pprot   = 3'b000;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    wait_cons(2, prod_shadow[2]);
    wait_idle();
    rec = get_record(cpl_base_of[2] + 16 * index);
    if (rec.status == ST_ABORTED) begin
      check(sweep_log.size() == sweeps + 2 && sweep_log[sweeps].kind == SWEEP_SLOT,
            "abort after a good load sweeps the slot");
      slot_model[0].full = 1'b0;
    end else begin
      check(rec.status == ST_OK, "abort after the commit point keeps OK");
      slot_model[0] = '{1'b1, 1'b1, 4, 1'b0, 7'd3};
    end
    ring_enable(2, 1'b1);
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 0, 256, 8'h00, 64'h10_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV after a late abort of KEY_LOAD");

    // ZEROIZE one slot and all slots
    run_job(2, zeroize(2, 0), plan_of(ST_OK), got, "ZEROIZE slot 2");
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 2, 1024, 8'h00, 64'h10_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV after ZEROIZE");
    check(got == ST_SLOT_EMPTY, "ZEROIZE empties the slot");
    run_job(2, zeroize(7, 0), plan_of(ST_OK), got, "ZEROIZE of an empty slot");
    run_job(1, zeroize(7, 1), plan_of(ST_OK), got, "ZEROIZE non-secure");
    run_job(2, zeroize(7, 1), plan_of(ST_OK), got, "ZEROIZE ALL");
    for (int k = 0; k < NumSlots; k++) check(!slot_model[k].full, "every slot empty after ALL");
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 4, 128, 8'h00, 64'h10_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV after ZEROIZE ALL");

    // an abort of ZEROIZE lets its sweep finish
    index = prod_shadow[2];
    sweeps = sweep_log.size();
    run_job(2, key_load(6, 512, 1, 0), plan_of(ST_OK), got, "KEY_LOAD before an aborted ZEROIZE");
    sweeps = sweep_log.size();
    index = prod_shadow[2];
    post(2, zeroize(6, 0));
    slot_sweep_cycles = 300;
    doorbell(2);
    while (!sweep.busy) @(posedge clk);
    idle_cycles(10);
    wr(ring_reg(2, OffAbort), 32'h1);
    wait_cons(2, prod_shadow[2]);
    wait_idle();
    rec = get_record(cpl_base_of[2] + 16 * index);
    check(rec.status == ST_ABORTED, "aborted ZEROIZE gives ABORTED");
    check(sweep_log.size() >= sweeps + 1 && sweep_log[sweeps].kind == SWEEP_SLOT &&
              sweep_log[sweeps].ended != 0 &&
              sweep_log[sweeps].ended - sweep_log[sweeps].req >= 300,
          "the ZEROIZE sweep ran to its end");
    slot_model[6].full = 1'b0;
    ring_enable(2, 1'b1);
    real_sweeps();
    run_job(2, secret_slot(OP_MODEXP_SEC, 6, 512, 8'h04, 64'h10_0000), plan_of(ST_OK), got,
            "MODEXP_SEC after an aborted ZEROIZE");
    check(got == ST_SLOT_EMPTY, "aborted ZEROIZE still empties the slot");
    secure_rings_off();
  endtask

  // One slot job at one output length, against the status of the interface note
  task automatic slot_output_case(desc_t desc, logic [15:0] len_out, status_e expected,
                                  string what);
    status_e got;
    desc.len_out = len_out;
    run_job(2, desc, plan_of(ST_OK), got, $sformatf("%s, len_out %0d", what, len_out));
    check(got == expected, $sformatf("%s gives %s", what, expected.name()));
  endtask

  task automatic test_secret_jobs();
    status_e got;
    status_e outcomes[6] = '{ST_OK, ST_OPERAND_RANGE, ST_VERIFY_FAULT, ST_ENTROPY_TIMEOUT,
                             ST_NOT_INVERTIBLE, ST_OK};
    desc_t desc;
    int index;
    int sweeps;
    int mark;
    dma_cmd_t cmd;
    record_t rec;
    $display("test: secret jobs");
    secure_rings_setup();
    fast_sweeps();
    seq_cycles_plan = 30;
    key_plan_cycles = 10;
    restore_slots();

    // every sequencer outcome sweeps before the record
    foreach (outcomes[i]) begin
      run_job(2, secret_slot(OP_RSA_CRT_PRIV, 1, 2048, 8'h03, 64'h20_0000), plan_of(outcomes[i]),
              got, $sformatf("RSA_CRT_PRIV outcome %02h", outcomes[i]));
      run_job(2, secret_slot(OP_MODEXP_SEC, 3, 200, 8'h05, 64'h20_0000), plan_of(outcomes[i]),
              got, $sformatf("MODEXP_SEC slot outcome %02h", outcomes[i]));
      desc = modexp(1000, 999, 64'h20_0000);
      desc.opcode = OP_MODEXP_SEC;
      run_job(1, desc, plan_of(outcomes[i]), got, $sformatf(
              "MODEXP_SEC memory outcome %02h", outcomes[i]));
    end

    // whole output of a slot job, on the 2,048-bit slot 1 and the 200-bit slot 3
    desc = secret_slot(OP_RSA_CRT_PRIV, 1, 1985, 8'h00, 64'h24_0000);
    slot_output_case(desc, 16'd249, ST_BAD_SIZE, "RSA_CRT_PRIV output below 8*s");
    slot_output_case(desc, 16'd255, ST_BAD_SIZE, "RSA_CRT_PRIV output one byte short");
    slot_output_case(desc, 16'd257, ST_BAD_SIZE, "RSA_CRT_PRIV output above 8*s");
    desc.len_out = 16'd249;
    desc.addr_out = 64'h100_0000_0000;
    run_job(2, desc, plan_of(ST_OK), got, "RSA_CRT_PRIV short output at a bad address");
    check(got == ST_BAD_SIZE, "short slot output is a size fault before the address");
    desc = secret_slot(OP_RSA_CRT_PRIV, 1, 1984, 8'h00, 64'h24_0000);
    desc.len_out = 16'd248;
    run_job(2, desc, plan_of(ST_OK), got, "RSA_CRT_PRIV bits 1984 on s = 32");
    check(got == ST_SLOT_MISMATCH, "slot size before the output length");
    desc = secret_slot(OP_RSA_CRT_PRIV, 1, 1985, 8'h03, 64'h24_0000);
    check(desc.len_out == 16'd256, "full slot output is 256 bytes");
    mark = log_mark();
    run_job(2, desc, plan_of(ST_OK), got, "RSA_CRT_PRIV bits 1985, len_out 256");
    check(got == ST_OK, "RSA_CRT_PRIV with the whole output runs");
    cmd = nth_op(mark, DMA_STORE, 0);
    check(cmd.len == 16'd256 && cmd.words == 7'd32 && cmd.base == WorkOut, $sformatf(
          "STORE of the whole slot output: len %0d, words %0d", cmd.len, cmd.words));
    desc = secret_slot(OP_MODEXP_SEC, 3, 200, 8'h04, 64'h24_0000);
    slot_output_case(desc, 16'd25, ST_BAD_SIZE, "MODEXP_SEC slot output of ceil(bits/8)");
    slot_output_case(desc, 16'd31, ST_BAD_SIZE, "MODEXP_SEC slot output one byte short");
    slot_output_case(desc, 16'd32, ST_OK, "MODEXP_SEC slot with the whole output");
    desc = modexp(1000, 999, 64'h24_0000);
    desc.opcode = OP_MODEXP_SEC;
    desc.len_out = 16'd125;
    run_job(2, desc, plan_of(ST_OK), got, "MODEXP_SEC memory exponent, len_out 125");
    check(got == ST_OK, "MODEXP_SEC with the exponent in memory keeps the output range");

    // odd s: A is zero-filled to 2h words
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 4, 128, 8'h00, 64'h20_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV s = 2");
    run_job(2, key_load(5, 1000, 0, 0), plan_of(ST_OK, 1, 33), got, "KEY_LOAD RSA s = 16");
    run_job(2, key_load(5, 900, 0, 0), plan_of(ST_OK, 1, 64), got, "KEY_LOAD RSA s = 15");
    run_job(2, secret_slot(OP_RSA_CRT_PRIV, 5, 900, 8'h03, 64'h20_0000), plan_of(ST_OK), got,
            "RSA_CRT_PRIV s = 15");

    // bus errors on the load and the store still sweep
    fault.delete();
    desc = secret_slot(OP_RSA_CRT_PRIV, 1, 2048, 8'h03, 64'h21_0000);
    fault[desc.addr_a] = RespSlverr;
    index = prod_shadow[2];
    sweeps = sweep_log.size();
    seq_status_plan = ST_OK;
    post(2, desc);
    doorbell(2);
    wait_cons(2, prod_shadow[2]);
    wait_idle();
    expect_record(2, index, ST_BUS_ERROR, 1'b1, 1'b0, RespSlverr);
    check(sweep_log.size() == sweeps + 1 && sweep_log[sweeps].kind == SWEEP_WORK,
          "load bus error of a secret job sweeps");
    fault.delete();
    desc = secret_slot(OP_MODEXP_SEC, 2, 256, 8'h04, 64'h22_0000);
    fault[desc.addr_out] = RespDecerr;
    index = prod_shadow[2];
    sweeps = sweep_log.size();
    post(2, desc);
    doorbell(2);
    wait_cons(2, prod_shadow[2]);
    wait_idle();
    expect_record(2, index, ST_BUS_ERROR, 1'b1, 1'b1, RespDecerr);
    check(sweep_log.size() == sweeps + 1 && sweep_log[sweeps].kind == SWEEP_WORK,
          "store bus error of a secret job sweeps");
    fault.delete();

    // an abort during the final sweep keeps one work sweep
    index = prod_shadow[2];
    sweeps = sweep_log.size();
    work_sweep_cycles = 400;
    post(2, secret_slot(OP_MODEXP_SEC, 2, 256, 8'h04, 64'h23_0000));
    doorbell(2);
    while (!(sweep.busy && sweep_log.size() > sweeps)) @(posedge clk);
    idle_cycles(50);
    wr(ring_reg(2, OffAbort), 32'h1);
    wait_cons(2, prod_shadow[2]);
    wait_idle();
    rec = get_record(cpl_base_of[2] + 16 * index);
    check(rec.status == ST_ABORTED, "abort in the final sweep gives ABORTED");
    check(sweep_log.size() == sweeps + 1, $sformatf(
          "abort in the final sweep adds no sweep (%0d)", sweep_log.size() - sweeps));
    ring_enable(2, 1'b1);
    fast_sweeps();
    secure_rings_off();
  endtask

  // Every opcode against every kind of slot, with right and wrong sizes, on a
  // secure and a non-secure ring.
  task automatic test_decode_matrix();
    status_e got;
    desc_t desc;
    int kinds[$];
    int slot_bits[NumSlots];
    int tried;
    int passed;
    $display("test: decode matrix");
    secure_rings_setup();
    fast_sweeps();
    seq_cycles_plan = 4;
    key_plan_cycles = 4;
    restore_slots();
    tried  = 0;
    passed = 0;
    for (int k = 0; k < NumSlots; k++) slot_bits[k] = baseline[k].full ? baseline[k].bits : 512;

    for (int ring = 1; ring <= 2; ring++) begin
      for (int slot = 0; slot < 5; slot++) begin
        for (int variant = 0; variant < 22; variant++) begin
          for (int size = 0; size < 6; size++) begin
            int bits;
            unique case (size)
              0: bits = slot_bits[slot];
              1: bits = slot_bits[slot] + 64;
              2: bits = 1;
              3: bits = 4097;
              4: bits = 64 * ceil_div(slot_bits[slot], 64) - 63;
              default: bits = 127;
            endcase
            if (bits < 2) desc = modmul(64, 64'h30_0000);
            else desc = modmul(bits > 4096 ? 4096 : bits, 64'h30_0000);
            desc.bits = 13'(bits);
            desc.slot = 3'(slot);
            unique case (variant)
              0: desc.opcode = OP_MODMUL;
              1: begin
                desc.opcode = OP_MODEXP_PUB;
                desc.ebits = 13'd17;
                desc.len_b = 16'd3;
              end
              2: begin
                desc.opcode = OP_MODEXP_SEC;
                desc.ebits = 13'd65;
                desc.len_b = 16'd16;
              end
              3: begin
                desc = secret_slot(OP_MODEXP_SEC, slot, 64, 8'h04, 64'h30_0000);
                desc.bits = 13'(bits);
                desc.len_a = 16'd1;
                desc.len_out = 16'((ceil_div(bits, 8) > 0) ? ceil_div(bits, 8) : 1);
              end
              4: begin
                desc = secret_slot(OP_MODEXP_SEC, slot, 64, 8'h05, 64'h30_0000);
                desc.bits = 13'(bits);
                desc.len_a = 16'd1;
                desc.len_out = 16'(8 * ceil_div(bits, 64));
              end
              5: begin
                desc.opcode = OP_MODEXP_SEC;
                desc.flags = 8'h01;
                desc.ebits = 13'd3;
                desc.len_b = 16'd1;
              end
              6, 7: begin
                desc = secret_slot(OP_RSA_CRT_PRIV, slot, 64, (variant == 7) ? 8'h03 : 8'h00,
                                   64'h30_0000);
                desc.bits = 13'(bits);
                desc.len_a = 16'(ceil_div(bits, 8) > 0 ? ceil_div(bits, 8) : 1);
                desc.len_out = (variant == 7) ? 16'(8 * ceil_div(bits, 64)) : desc.len_a;
              end
              8: desc.opcode = OP_MODINV;
              9: desc = key_load(slot, bits, 0, 0);
              10: desc = key_load(slot, bits, 1, 1);
              11: desc = zeroize(slot, 0);
              12: desc = zeroize(slot, 1);
              13: desc.opcode = 8'h00;
              14: desc.opcode = 8'h08;
              15: begin
                desc = secret_slot(OP_MODEXP_SEC, slot, 64, 8'h84, 64'h30_0000);
                desc.bits = 13'(bits);
              end
              16: begin
                desc = secret_slot(OP_MODEXP_SEC, slot, 64, 8'h04, 64'h30_0000);
                desc.bits = 13'(bits);
                desc.ebits = 13'd1;
                desc.len_out = 16'(ceil_div(bits, 8) > 0 ? ceil_div(bits, 8) : 1);
              end
              17: begin
                desc = secret_slot(OP_RSA_CRT_PRIV, slot, 64, 8'h00, 64'h30_0000);
                desc.bits = 13'(bits);
                desc.len_a = 16'(8 * ceil_div(bits, 64) + 1);
                desc.len_out = 16'(ceil_div(bits, 8) > 0 ? ceil_div(bits, 8) : 1);
              end
              18: begin
                desc = secret_slot(OP_RSA_CRT_PRIV, slot, 64, 8'h00, 64'h30_0000);
                desc.bits = 13'(bits);
                desc.len_a = 16'd8;
                desc.len_out = 16'(8 * ceil_div(bits, 64));
                desc.addr_out = 64'h100_0000_0000 - 64'(desc.len_out) + 64'd1;
              end
              19: begin
                desc.opcode = OP_MODEXP_SEC;
                desc.ebits = 13'd0;
              end
              20: begin
                desc.opcode = OP_MODEXP_SEC;
                desc.ebits = 13'd64;
                desc.len_b = 16'd9;
              end
              default: begin
                desc = secret_slot(OP_MODEXP_SEC, slot, 64, 8'h04, 64'h30_0000);
                desc.bits = 13'(bits);
                desc.len_a = 16'd8;
                desc.len_out = 16'(8 * ceil_div(bits, 64));
                desc.addr_a = 64'h1_0000_0000_0000;
              end
            endcase
            run_job(ring, desc, plan_of(ST_OK, 1, 9 + slot), got, $sformatf(
                    "matrix ring %0d slot %0d variant %0d size %0d", ring, slot, variant, size));
            tried++;
            if (got == ST_OK) passed++;
            if ((desc.opcode == OP_KEY_LOAD || desc.opcode == OP_ZEROIZE) && got == ST_OK) begin
              restore_slots();
            end
          end
        end
      end
    end
    $display("  decode matrix: %0d descriptors, %0d passed decode and ran", tried, passed);
    secure_rings_off();
  endtask

  // Random descriptors near the size and address limits.
  task automatic test_random_decode(int count);
    status_e got;
    desc_t desc;
    int bits;
    int pick;
    $display("test: random descriptors");
    secure_rings_setup();
    fast_sweeps();
    seq_cycles_plan = 4;
    key_plan_cycles = 4;
    restore_slots();
    for (int i = 0; i < count; i++) begin
      pick = $urandom_range(9, 0);
      bits = (pick < 3) ? int'($urandom_range(4100, 0)) :
          (pick < 6) ? int'(baseline[$urandom_range(4, 1)].bits) + int'($urandom_range(2, 0)) - 1 :
          int'($urandom_range(300, 60));
      desc = '0;
      desc.opcode = 8'($urandom_range(8, 0));
      desc.flags = 8'($urandom_range(63, 0));
      if ($urandom_range(15, 0) == 0) desc.flags[7:6] = 2'($urandom_range(3, 1));
      desc.slot = 3'($urandom_range(5, 0));
      desc.bits = 13'(bits);
      desc.ebits = ($urandom_range(3, 0) == 0) ? 13'd0 : 13'($urandom_range(4097, 1));
      desc.len_a = 16'($urandom_range(8 * ceil_div(bits, 64) + 1, 0));
      desc.len_b = 16'($urandom_range(8 * ceil_div(int'(desc.ebits), 64) + 1, 0));
      desc.len_n = 16'($urandom_range(8 * ceil_div(bits, 64) + 1, 0));
      desc.len_out = 16'($urandom_range(8 * ceil_div(bits, 64) + 1,
                                        (bits > 8) ? ceil_div(bits, 8) - 1 : 0));
      desc.addr_a = ($urandom_range(7, 0) == 0) ? 64'h100_0000_0000 - 64'($urandom_range(600, 0))
          : 64'h40_0000;
      desc.addr_b = ($urandom_range(7, 0) == 0) ? 64'h100_0000_0000 - 64'($urandom_range(600, 0))
          : 64'h41_0000;
      desc.addr_n = ($urandom_range(15, 0) == 0) ? 64'h8000_0000_0000_0000 : 64'h42_0000;
      desc.addr_out = ($urandom_range(7, 0) == 0) ?
          64'h100_0000_0000 - 64'($urandom_range(600, 0)) : 64'h43_0000;
      run_job($urandom_range(2, 1), desc, plan_of(ST_OK, $urandom_range(3, 0) != 0,
                                                   $urandom_range(64, 1)), got,
              $sformatf("random descriptor %0d", i));
      if (desc.opcode == OP_KEY_LOAD || desc.opcode == OP_ZEROIZE) restore_slots();
    end
    secure_rings_off();
  endtask

  // Hold changes away from the clock edge, as power control's flop would.
  task automatic set_hold(logic value);
    @(negedge clk);
    hold = value;
  endtask

  task automatic test_hold();
    int mark;
    logic [31:0] data;
    $display("test: power hold");
    ring_setup(0, 3, 1'b0);
    ring_enable(0, 1'b0);
    real_sweeps();
    seq_status_plan = ST_OK;
    seq_cycles_plan = 200;
    idle_cycles(2);
    check(pwr.quiet && !pwr.work, "quiet with no work");

    // no fetch while hold is high, registers work
    set_hold(1'b1);
    mark = log_mark();
    post(0, modmul(256, 64'h5_0000));
    doorbell(0);
    idle_cycles(2);
    check(pwr.work, "work with a descriptor waiting");
    check(pwr.quiet, "quiet while held with no job");
    idle_cycles(100);
    check(count_ops(mark, DMA_FETCH) == 0, "no fetch while hold is high");
    rd_check(ring_reg(0, OffProd), 32'd1);
    wr(12'h010, 32'd99);
    rd_check(12'h010, 32'd99);
    wr(12'h010, 32'd0);
    set_hold(1'b0);
    while (!u_host.job_active) @(posedge clk);
    @(negedge clk);
    check(!pwr.quiet, "not quiet with a job open");

    // a job already fetched runs on
    set_hold(1'b1);
    post(0, modmul(256, 64'h5_0000));
    doorbell(0);
    wait_cons(0, 1);
    idle_cycles(100);
    rd_check(ring_reg(0, OffCons), 32'd1);
    check(count_ops(mark, DMA_FETCH) == 1, "the second job waits for hold to fall");
    check(pwr.work, "work while the second descriptor waits");
    idle_cycles(2);
    check(pwr.quiet, "quiet after the record");
    set_hold(1'b0);
    wait_cons(0, 2);
    wait_idle();
    idle_cycles(2);
    check(pwr.quiet && !pwr.work, "quiet and no work at the end");

    // psel alone breaks quiet
    @(negedge clk);
    psel = 1'b1;
    paddr = 12'h000;
    pwrite = 1'b0;
    @(posedge clk);
    check(!pwr.quiet, "not quiet during an APB transfer");
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // a disabled ring has no work
    post(0, modmul(256, 64'h5_0000));
    doorbell(0);
    wr(ring_reg(0, OffCtrl), 32'h0);
    idle_cycles(2);
    check(!pwr.work, "a disabled ring has no work");
    ring_enable(0, 1'b0);
    wait_cons(0, 3);
    wait_idle();
    wr(ring_reg(0, OffCtrl), 32'h0);
  endtask

  task automatic test_cycles();
    record_t rec;
    int seq_cycles_plan_list[4] = '{1, 57, 300, 1000};
    int index;
    $display("test: record cycles");
    ring_setup(0, 2, 1'b0);
    ring_enable(0, 1'b0);
    real_sweeps();
    foreach (seq_cycles_plan_list[i]) begin
      seq_cycles_plan = seq_cycles_plan_list[i];
      post(0, modmul(256, 64'h6_0000));
      doorbell(0);
      wait_cons(0, (i + 1) % 4);
      wait_idle();
      index = i % 4;
      rec = get_record(cpl_base_of[0] + 64'(16 * index));
      check(rec.cycles == 32'(t_aw - t_fetch), $sformatf(
            "cycles %0d, expected %0d from the FETCH request (counted) to the record AWVALID",
            rec.cycles, t_aw - t_fetch));
    end
    wr(ring_reg(0, OffCtrl), 32'h0);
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
    work_sweep_cycles = WorkSweepCycles;
    slot_sweep_cycles = SlotSweepCycles;
    all_sweep_cycles = WorkSweepCycles;
    key_plan_ok = 1'b1;
    key_plan_ebits = '0;
    key_plan_cycles = 20;
    key_aborts = 0;
    hold = 1'b0;
    job_runs = 0;
    foreach (slot_model[k]) slot_model[k] = '{1'b0, 1'b0, 0, 1'b0, '0};
    foreach (baseline[k]) baseline[k] = '{1'b0, 512, 1'b0, 1'b0, 0};
    baseline[1] = '{1'b1, 2048, 1'b0, 1'b0, 17};
    baseline[2] = '{1'b1, 256, 1'b1, 1'b0, 0};
    baseline[3] = '{1'b1, 200, 1'b1, 1'b1, 0};
    baseline[4] = '{1'b1, 128, 1'b0, 1'b0, 2};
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
    test_entropy_timeout();
    test_cycles();
    test_hold();
    test_key_load();
    test_secret_jobs();
    test_decode_matrix();
    test_random_decode(400);
    test_reset_mid_job();

    $display("%0d jobs through the decode checks", job_runs);
    $display("%0d checks, %0d failures", checks, errors);
    if (errors == 0) $display("PASS rpk_host_tb");
    else $display("FAIL rpk_host_tb");
    $finish;
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
