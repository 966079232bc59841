// Scratchpad and key vault in four SRAM banks with per-bank arbitration and a zeroize sweep.
module rpk_spad
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpk_spad_if.responder dma_port,
    rpk_spad_if.responder seq_port,
    rpk_sweep_if.spad     sweep,

    output logic             km_req,
    input  logic             km_valid,
    output logic             km_ready,
    input  logic [WordW-1:0] km_data,
    input  logic             km_last
);

  localparam int unsigned BankSelW = $clog2(NumBanks);
  localparam int unsigned SlotBankAw = BankAw - SlotW;  // slot words in one bank
  localparam logic [BankAw-1:0] FullLast = '1;
  localparam logic [BankAw-1:0] SlotLast = BankAw'({SlotBankAw{1'b1}});

  localparam logic [NumBanks-1:0] WorkBanks = 4'b0011;
  localparam logic [NumBanks-1:0] VaultBanks = 4'b1100;

  typedef enum logic [1:0] {
    RUN_BOOT,
    RUN_WORK,
    RUN_SLOT,
    RUN_ALL
  } run_e;

  // BANKS
  logic [NumBanks-1:0]             bank_ce;
  logic [NumBanks-1:0]             bank_we;
  logic [NumBanks-1:0][BankAw-1:0] bank_addr;
  logic [NumBanks-1:0][ WordW-1:0] bank_wdata;
  logic [NumBanks-1:0][ WordW-1:0] bank_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    rpk_ram_sp #(
        .Depth(1 << BankAw),
        .Width(WordW)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // SWEEP
  logic                sweep_busy_q;
  run_e                sweep_run_q;
  logic [   SlotW-1:0] sweep_slot_q;
  logic [  BankAw-1:0] sweep_count_q;
  logic                boot_done_q;
  logic                sweep_last;
  logic [  BankAw-1:0] sweep_addr;
  logic [NumBanks-1:0] sweep_banks;
  run_e                sweep_run_next;

  always_comb begin
    case (sweep.kind)
      SWEEP_WORK: sweep_run_next = RUN_WORK;
      SWEEP_SLOT: sweep_run_next = RUN_SLOT;
      // An undefined kind clears every slot, which errs on the safe side.
      default: sweep_run_next = RUN_ALL;
    endcase
  end

  always_comb begin
    sweep_last  = sweep_count_q == FullLast;
    sweep_addr  = sweep_count_q;
    sweep_banks = '0;
    unique case (sweep_run_q)
      RUN_BOOT: sweep_banks = WorkBanks | VaultBanks;
      RUN_WORK: sweep_banks = WorkBanks;
      RUN_SLOT: begin
        sweep_banks = VaultBanks;
        sweep_last  = sweep_count_q == SlotLast;
        sweep_addr  = {sweep_slot_q, sweep_count_q[SlotBankAw-1:0]};
      end
      RUN_ALL:  sweep_banks = VaultBanks;
    endcase
    if (!sweep_busy_q) sweep_banks = '0;
  end

  // The reset sweep starts straight out of reset and holds off every port
  // until all four banks are clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy_q  <= 1'b1;
      sweep_run_q   <= RUN_BOOT;
      sweep_slot_q  <= '0;
      sweep_count_q <= '0;
      boot_done_q   <= 1'b0;
    end else if (sweep_busy_q) begin
      sweep_count_q <= sweep_count_q + BankAw'(1);
      if (sweep_last) begin
        sweep_busy_q  <= 1'b0;
        sweep_count_q <= '0;
        if (sweep_run_q == RUN_BOOT) boot_done_q <= 1'b1;
      end
    end else if (sweep.req) begin
      sweep_busy_q <= 1'b1;
      sweep_run_q  <= sweep_run_next;
      sweep_slot_q <= sweep.slot;
    end
  end

  assign sweep.busy      = sweep_busy_q;
  assign sweep.boot_done = boot_done_q;

  // KEY MANAGER PORT
  // KEY_LOAD is not part of this build, so the port never asks for a stream
  // and the vault write port below stays idle.
  logic              key_write_valid;
  logic [HalfAw-1:0] key_write_addr;  // word address inside the vault
  logic [ WordW-1:0] key_write_data;
  logic              key_write_ready;

  assign km_req          = 1'b0;
  assign km_ready        = 1'b0;
  assign key_write_valid = 1'b0;
  assign key_write_addr  = '0;
  assign key_write_data  = '0;

  /* verilator lint_off UNUSEDSIGNAL */  // stream inputs wait for KEY_LOAD
  logic key_stream_unused;
  assign key_stream_unused = km_valid ^ km_last ^ (^km_data) ^ key_write_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEST DECODE
  logic [BankSelW-1:0] seq_bank;
  logic [  BankAw-1:0] seq_bank_addr;
  logic                seq_vault;
  logic [  BankAw-1:0] dma_bank_addr;
  logic [BankSelW-1:0] key_bank;
  logic [  BankAw-1:0] key_bank_addr;

  assign seq_vault     = seq_port.addr[SpadAw-1];
  assign seq_bank      = {seq_vault, seq_port.addr[0]};
  assign seq_bank_addr = seq_port.addr[HalfAw-1:1];
  assign dma_bank_addr = dma_port.addr[HalfAw-1:1];
  assign key_bank      = {1'b1, key_write_addr[0]};
  assign key_bank_addr = key_write_addr[HalfAw-1:1];

  // ARBITRATION
  // Sweep first, then key writes, then the sequencer, then the DMA. A
  // sequencer write into the vault is granted and dropped, so the
  // requester never hangs on it.
  logic [NumBanks-1:0] key_hit;
  logic [NumBanks-1:0] seq_hit;
  logic [NumBanks-1:0] dma_hit;

  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    assign key_hit[b] = rst_n && VaultBanks[b] && key_write_valid && key_bank == BankSelW'(b)
        && !sweep_banks[b];
    assign seq_hit[b] = rst_n && seq_port.req && seq_bank == BankSelW'(b) && !sweep_banks[b]
        && !key_hit[b];
  end

  // The DMA decodes only the working banks, so it has no path into the vault.
  for (genvar b = 0; b < NumBanks; b++) begin : g_dma_arb
    if (WorkBanks[b]) begin : g_work
      assign dma_hit[b] = rst_n && dma_port.req && dma_port.addr[0] == 1'(b) && !sweep_banks[b]
          && !seq_hit[b];
    end else begin : g_vault
      assign dma_hit[b] = 1'b0;
    end
  end

  assign key_write_ready = |key_hit;
  assign seq_port.gnt    = |seq_hit;
  assign dma_port.gnt    = |dma_hit;

  // BANK INPUTS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_in
    if (WorkBanks[b]) begin : g_work
      always_comb begin
        bank_ce[b] = sweep_banks[b] || seq_hit[b] || dma_hit[b];
        bank_we[b] = sweep_banks[b] || (seq_hit[b] && seq_port.we) || (dma_hit[b] && dma_port.we);
        if (sweep_banks[b]) begin
          bank_addr[b]  = sweep_addr;
          bank_wdata[b] = '0;
        end else if (seq_hit[b]) begin
          bank_addr[b]  = seq_bank_addr;
          bank_wdata[b] = seq_port.wdata;
        end else begin
          bank_addr[b]  = dma_bank_addr;
          bank_wdata[b] = dma_port.wdata;
        end
      end
    end else begin : g_vault
      logic seq_read;

      assign seq_read = seq_hit[b] && !seq_port.we;

      always_comb begin
        bank_ce[b] = sweep_banks[b] || key_hit[b] || seq_read;
        bank_we[b] = sweep_banks[b] || key_hit[b];
        if (sweep_banks[b]) begin
          bank_addr[b]  = sweep_addr;
          bank_wdata[b] = '0;
        end else if (key_hit[b]) begin
          bank_addr[b]  = key_bank_addr;
          bank_wdata[b] = key_write_data;
        end else begin
          bank_addr[b]  = seq_bank_addr;
          bank_wdata[b] = '0;
        end
      end
    end
  end

  // READ RETURN
  // The bank read takes one cycle and the port register one more, which
  // gives PortReadLat.
  logic                seq_read_q;
  logic [BankSelW-1:0] seq_read_bank_q;
  logic                seq_rvalid_q;
  logic [   WordW-1:0] seq_rdata_q;
  logic                dma_read_q;
  logic                dma_read_bank_q;
  logic                dma_rvalid_q;
  logic [   WordW-1:0] dma_rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_read_q      <= 1'b0;
      seq_read_bank_q <= '0;
      seq_rvalid_q    <= 1'b0;
      dma_read_q      <= 1'b0;
      dma_read_bank_q <= 1'b0;
      dma_rvalid_q    <= 1'b0;
    end else begin
      seq_read_q   <= seq_port.gnt && !seq_port.we;
      seq_rvalid_q <= seq_read_q;
      dma_read_q   <= dma_port.gnt && !dma_port.we;
      dma_rvalid_q <= dma_read_q;
      if (seq_port.gnt) seq_read_bank_q <= seq_bank;
      if (dma_port.gnt) dma_read_bank_q <= dma_port.addr[0];
    end
  end

  always_ff @(posedge clk) begin
    if (seq_read_q) seq_rdata_q <= bank_rdata[seq_read_bank_q];
    if (dma_read_q) dma_rdata_q <= bank_rdata[dma_read_bank_q];
  end

  assign seq_port.rvalid = seq_rvalid_q;
  assign seq_port.rdata  = seq_rdata_q;
  assign dma_port.rvalid = dma_rvalid_q;
  assign dma_port.rdata  = dma_rdata_q;

endmodule
