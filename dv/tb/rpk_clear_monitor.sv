module rpk_clear_monitor
  import rpk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input longint unsigned          cycle,

    // descriptor, record command and the record's AW
    input logic                     desc_valid,
    input logic            [ 511:0] desc_data,
    input logic                     cmd_valid,
    input logic                     cmd_ready,
    input dma_cmd_t                 cmd,
    input logic                     awvalid,
    input logic            [AxiAw-1:0] awaddr,
    input logic                     rvalid,
    input logic                     rready,
    input logic            [     1:0] rresp,

    // clears
    input logic                     pair_clearing,
    input logic                     addinv_cmd_valid,
    input logic                     addinv_cmd_ready,
    input ai_cmd_t                  addinv_cmd,
    input logic                     addinv_busy,
    input logic                     sweep_req,
    input sweep_e                   sweep_kind,
    input logic                     sweep_busy
);

  /* verilator lint_off BLKSEQ */  // monitor state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // monitors are not reset with the DUT and start from declared values

  typedef enum int {
    CLEAR_PAIR,
    CLEAR_ADDINV,
    CLEAR_WORK
  } clear_e;

  localparam int NumClears = 3;
  localparam int ReportWords = 4;  // nonzero words printed per check

  int unsigned     error_count = 0;

  // Checks run, for the tests
  int unsigned     secret_checks = 0;
  int unsigned     aborted_checks = 0;
  int unsigned     dirty_checks = 0;
  int unsigned     aborted_dirty = 0;
  int unsigned     read_data_dirty = 0;  // secret records with a bank's read data nonzero

  // Last interval of each clear, as cycles
  longint unsigned clear_start[NumClears];
  longint unsigned clear_end[NumClears];
  int unsigned     clear_count[NumClears];

  logic [7:0]      job_opcode = '0;
  bit              job_has_desc = 0;
  bit              fetch_error = 0;  // an R beat with an error before the descriptor
  bit              record_pending = 0;
  logic [AxiAw-1:0] record_addr = '0;
  logic [7:0]      record_status = '0;
  bit              addinv_clearing = 0;
  bit              work_sweeping = 0;
  bit              pair_clearing_prev = 0;

  int              nonzero_words;
  string           nonzero_report;
  int              dirty_banks;
  string           read_data_report;

  initial begin
    foreach (clear_start[k]) begin
      clear_start[k] = 0;
      clear_end[k]   = 0;
      clear_count[k] = 0;
    end
  end

  function automatic void monitor_error(string msg);
    error_count++;
    $display("ERROR: clear monitor: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic void note_word(string buffer, int index, logic [63:0] value);
    nonzero_words++;
    if (nonzero_words <= ReportWords)
      nonzero_report = {nonzero_report, $sformatf(" %s[%0d]=%016h", buffer, index, value)};
  endfunction

`define RPK_CLEAR_SCAN(buffer, name) \
    for (int i = 0; i < $size(buffer); i++) \
      if (buffer[i] != '0) note_word(name, i, buffer[i]);

  // Every unit buffer and the working half of the scratchpad
  function automatic void scan_buffers();
    nonzero_words  = 0;
    nonzero_report = "";
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_region[0].u_region.mem, "region0")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_region[1].u_region.mem, "region1")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_region[2].u_region.mem, "region2")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_region[3].u_region.mem, "region3")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.u_modulus.mem, "modulus")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_unit[0].u_mont.u_t.mem, "mont0.T")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_unit[0].u_mont.u_tn.mem, "mont0.TN")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_unit[1].u_mont.u_t.mem, "mont1.T")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_mont_pair.g_unit[1].u_mont.u_tn.mem, "mont1.TN")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_addinv.g_buf[0].u_buf.mem, "addinv0")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_addinv.g_buf[1].u_buf.mem, "addinv1")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_addinv.g_buf[2].u_buf.mem, "addinv2")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_addinv.g_buf[3].u_buf.mem, "addinv3")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_addinv.g_buf[4].u_buf.mem, "addinv4")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_addinv.g_buf[5].u_buf.mem, "addinv5")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_spad.g_bank[0].u_ram.mem, "bank0")
    `RPK_CLEAR_SCAN(rpk_tb.dut.u_spad.g_bank[1].u_ram.mem, "bank1")
  endfunction

`undef RPK_CLEAR_SCAN

  // Read data of every scratchpad bank, vault banks included
  function automatic void scan_read_data();
    logic [WordW-1:0] read_data[NumBanks];
    read_data[0] = rpk_tb.dut.u_spad.g_bank[0].u_ram.rdata;
    read_data[1] = rpk_tb.dut.u_spad.g_bank[1].u_ram.rdata;
    read_data[2] = rpk_tb.dut.u_spad.g_bank[2].u_ram.rdata;
    read_data[3] = rpk_tb.dut.u_spad.g_bank[3].u_ram.rdata;
    dirty_banks = 0;
    read_data_report = "";
    foreach (read_data[b])
    if (read_data[b] != '0) begin
      dirty_banks++;
      read_data_report = {read_data_report, $sformatf(" bank%0d.rdata=%016h", b, read_data[b])};
    end
  endfunction

  // Nonzero words of one scratchpad bank, for the reset sweep
  function automatic int bank_words(int bank);
    int count = 0;
    case (bank)
      0: for (int i = 0; i < $size(rpk_tb.dut.u_spad.g_bank[0].u_ram.mem); i++)
           count += int'(rpk_tb.dut.u_spad.g_bank[0].u_ram.mem[i] != '0);
      1: for (int i = 0; i < $size(rpk_tb.dut.u_spad.g_bank[1].u_ram.mem); i++)
           count += int'(rpk_tb.dut.u_spad.g_bank[1].u_ram.mem[i] != '0);
      2: for (int i = 0; i < $size(rpk_tb.dut.u_spad.g_bank[2].u_ram.mem); i++)
           count += int'(rpk_tb.dut.u_spad.g_bank[2].u_ram.mem[i] != '0);
      default: for (int i = 0; i < $size(rpk_tb.dut.u_spad.g_bank[3].u_ram.mem); i++)
           count += int'(rpk_tb.dut.u_spad.g_bank[3].u_ram.mem[i] != '0);
    endcase
    return count;
  endfunction

  // Decode rejects read no key word, so only jobs past decode must clear
  function automatic bit secret_job(logic [7:0] opcode, bit has_desc, logic [7:0] status);
    bit secret = has_desc && (opcode == 8'(OP_MODEXP_SEC) || opcode == 8'(OP_RSA_CRT_PRIV));
    bit rejected = status >= 8'(ST_BAD_OPCODE) && status <= 8'(ST_UNSUPPORTED);
    return secret && !rejected;
  endfunction

  // RECORD COMMIT POINT
  always @(posedge clk) begin
    if (!rst_n) begin
      job_has_desc = 0;
      fetch_error = 0;
      record_pending = 0;
      addinv_clearing = 0;
      work_sweeping = 0;
      pair_clearing_prev = 0;
    end else begin
      // Between a record's AW and the next descriptor the only read is that
      // descriptor's fetch. A fetch with an error response still delivers
      // the descriptor, but the job never reaches decode, so no clear is due.
      if (rvalid && rready && rresp[1] && !job_has_desc) fetch_error = 1;
      if (desc_valid) begin
        job_opcode   = desc_data[7:0];
        job_has_desc = !fetch_error;
        fetch_error  = 0;
      end
      if (cmd_valid && cmd_ready && cmd.op == DMA_RECORD) begin
        record_pending = 1;
        record_addr = cmd.addr;
        record_status = cmd.record[7:0];
      end

      if (awvalid && record_pending && awaddr == record_addr) begin
        if (secret_job(job_opcode, job_has_desc, record_status)) begin
          scan_buffers();
          secret_checks++;
          if (nonzero_words != 0) begin
            dirty_checks++;
            monitor_error($sformatf(
                          "%0d nonzero buffer words at the record AW of a %s job with status 0x%02h:%s",
                          nonzero_words,
                          opcode_name(job_opcode),
                          record_status,
                          nonzero_report
                          ));
          end

          // Every sweep ends with a read of a zero row, so no bank output
          // may still hold a word of the job
          scan_read_data();
          if (dirty_banks != 0) begin
            read_data_dirty++;
            monitor_error($sformatf(
                          "nonzero read data on %0d of %0d banks at the record AW of a %s job with status 0x%02h:%s",
                          dirty_banks,
                          NumBanks,
                          opcode_name(job_opcode),
                          record_status,
                          read_data_report
                          ));
          end
        end else if (record_status == 8'(ST_ABORTED)) begin
          // Counted here and failed only by the tests that abort on purpose
          scan_buffers();
          aborted_checks++;
          if (nonzero_words != 0) begin
            aborted_dirty++;
            $display("NOTE clear monitor: %0d nonzero buffer words at the ABORTED record AW of a %s job:%s (cycle %0d)",
                     nonzero_words, job_has_desc ? opcode_name(job_opcode) : "unfetched",
                     nonzero_report, cycle);
          end
        end
        record_pending = 0;
        job_has_desc   = 0;
        fetch_error    = 0;
      end

      // Clear intervals
      if (pair_clearing && !pair_clearing_prev) begin
        clear_start[CLEAR_PAIR] = cycle;
        clear_count[CLEAR_PAIR]++;
      end
      if (!pair_clearing && pair_clearing_prev) clear_end[CLEAR_PAIR] = cycle;
      pair_clearing_prev = pair_clearing;

      if (addinv_clearing && !addinv_busy) begin
        addinv_clearing = 0;
        clear_end[CLEAR_ADDINV] = cycle;
      end
      if (addinv_cmd_valid && addinv_cmd_ready && addinv_cmd.op == AI_CLEAR) begin
        addinv_clearing = 1;
        clear_start[CLEAR_ADDINV] = cycle;
        clear_count[CLEAR_ADDINV]++;
      end

      if (work_sweeping && !sweep_busy) begin
        work_sweeping = 0;
        clear_end[CLEAR_WORK] = cycle;
      end
      if (sweep_req && sweep_kind == SWEEP_WORK) begin
        work_sweeping = 1;
        clear_start[CLEAR_WORK] = cycle;
        clear_count[CLEAR_WORK]++;
      end
    end
  end

  function automatic string opcode_name(logic [7:0] code);
    opcode_e op = opcode_e'(code);
    return (code inside {[8'h01 : 8'h07]}) ? op.name() : $sformatf("OP_%02x", code);
  endfunction

  final
    $display("NOTE clear monitor: %0d secret records (%0d with nonzero words, %0d with nonzero bank read data), %0d other ABORTED records (%0d with nonzero words)",
             secret_checks, dirty_checks, read_data_dirty, aborted_checks, aborted_dirty);

endmodule
