// Key-slot firewall assertions on the scratchpad, the host decode and scheduler, and the sequencer.

// SCRATCHPAD
module rpk_firewall_spad_checker
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              dma_gnt,
    input logic              dma_we,
    input logic [HalfAw-1:0] dma_addr,
    input logic [ WordW-1:0] dma_wdata,
    input logic              dma_rvalid,
    input logic [ WordW-1:0] dma_rdata,

    input logic              seq_gnt,
    input logic              seq_we,
    input logic [SpadAw-1:0] seq_addr,
    input logic [ WordW-1:0] seq_wdata,

    input logic              key_write_ready,
    input logic [HalfAw-1:0] key_write_addr,
    input logic [ WordW-1:0] key_write_data,

    input logic [NumBanks-1:0]             sweep_banks,
    input logic [NumBanks-1:0]             key_hit,
    input logic [NumBanks-1:0]             dma_hit,
    input logic [NumBanks-1:0]             bank_ce,
    input logic [NumBanks-1:0]             bank_we,
    input logic [NumBanks-1:0][BankAw-1:0] bank_addr,
    input logic [NumBanks-1:0][ WordW-1:0] bank_wdata,
    input logic [NumBanks-1:0][ WordW-1:0] bank_rdata
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [BankAw-1:0] key_row;
  logic [BankAw-1:0] dma_row;
  logic              key_bank;  // 0 for bank 2, 1 for bank 3
  logic              dma_bank;

  assign key_row  = key_write_addr[HalfAw-1:1];
  assign key_bank = key_write_addr[0];
  assign dma_row  = dma_addr[HalfAw-1:1];
  assign dma_bank = dma_addr[0];

  // KEY-MANAGER PORT
  a_key_never_work :
  assert property (key_hit[1:0] == 2'b00);
  a_key_write_lands :
  assert property (key_write_ready |-> bank_we[2+key_bank] && bank_addr[2+key_bank] == key_row
      && bank_wdata[2+key_bank] == key_write_data);

  // DMA PORT
  a_dma_never_vault :
  assert property (dma_hit[3:2] == 2'b00);
  a_dma_lands :
  assert property (dma_gnt |-> bank_ce[dma_bank] && bank_addr[dma_bank] == dma_row
      && bank_we[dma_bank] == dma_we);

  // A DMA read returns the output of the working bank that it read. The
  // pipe clears in reset, because a read granted before a reset never
  // returns.
  logic [PortReadLat-1:0] dma_reads_q;
  logic                   dma_read_bank_q;
  logic [      WordW-1:0] dma_read_word;

  always_ff @(posedge clk) begin
    if (!rst_n) dma_reads_q <= '0;
    else dma_reads_q <= {dma_reads_q[PortReadLat-2:0], dma_gnt && !dma_we};
    if (dma_gnt && !dma_we) dma_read_bank_q <= dma_bank;
  end

  assign dma_read_word = dma_read_bank_q ? bank_rdata[1] : bank_rdata[0];

  a_dma_return_work :
  assert property (dma_reads_q[PortReadLat-1] |-> dma_rvalid
      && dma_rdata == $past(dma_read_word));

  // BANK WRITES
  for (genvar b = 0; b < 2; b++) begin : g_work
    logic seq_write;
    logic dma_write;

    assign seq_write = seq_gnt && seq_we && !seq_addr[SpadAw-1] && seq_addr[0] == 1'(b);
    assign dma_write = dma_gnt && dma_we && dma_bank == 1'(b);

    a_work_write_source :
    assert property (bank_we[b] |-> (sweep_banks[b] ? bank_wdata[b] == '0 : seq_write
        ? bank_wdata[b] == seq_wdata : dma_write && bank_wdata[b] == dma_wdata));
  end

  for (genvar b = 2; b < NumBanks; b++) begin : g_vault
    a_vault_write_source :
    assert property (bank_we[b] |-> (sweep_banks[b] ? bank_wdata[b] == '0
        : key_write_ready && key_bank == 1'(b - 2) && bank_wdata[b] == key_write_data));
  end

endmodule

bind rpk_spad rpk_firewall_spad_checker u_firewall_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .dma_gnt        (dma_port.gnt),
    .dma_we         (dma_port.we),
    .dma_addr       (dma_port.addr),
    .dma_wdata      (dma_port.wdata),
    .dma_rvalid     (dma_port.rvalid),
    .dma_rdata      (dma_port.rdata),
    .seq_gnt        (seq_port.gnt),
    .seq_we         (seq_port.we),
    .seq_addr       (seq_port.addr),
    .seq_wdata      (seq_port.wdata),
    .key_write_ready(key_write_ready),
    .key_write_addr (key_write_addr),
    .key_write_data (key_write_data),
    .sweep_banks    (sweep_banks),
    .key_hit        (key_hit),
    .dma_hit        (dma_hit),
    .bank_ce        (bank_ce),
    .bank_we        (bank_we),
    .bank_addr      (bank_addr),
    .bank_wdata     (bank_wdata),
    .bank_rdata     (bank_rdata)
);

// HOST DECODE
module rpk_firewall_decode_checker
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    start,
    input desc_t   desc,
    input logic    nonsecure,
    input logic    valid,
    input status_e status
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Privileged descriptors from the opcode and flag encodings
  logic privileged;

  assign privileged = desc.opcode == 8'h06 || desc.opcode == 8'h07 || desc.opcode == 8'h04
      || (desc.opcode == 8'h03 && desc.flags[2]);

  a_privilege_denied :
  assert property (start && nonsecure && privileged |-> ##2 valid && status != ST_OK);

endmodule

bind rpk_host_decode rpk_firewall_decode_checker u_firewall_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .desc     (desc),
    .nonsecure(nonsecure),
    .valid    (valid),
    .status   (status)
);

// HOST SCHEDULER
module rpk_firewall_sched_checker
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   nonsecure,  // the running job came from a non-secure ring
    input logic   job_start,
    input job_t   job_params,
    input logic   key_start,
    input logic   sweep_req,
    input sweep_e sweep_kind
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic slot_job;

  assign slot_job = job_params.opcode == OP_RSA_CRT_PRIV
      || (job_params.opcode == OP_MODEXP_SEC && job_params.flags[FlagSlotExp]);

  a_slot_job_secure :
  assert property (job_start && slot_job |-> !nonsecure);
  a_key_load_secure :
  assert property (key_start |-> !nonsecure);
  a_vault_sweep_secure :
  assert property (sweep_req && sweep_kind != SWEEP_WORK |-> !nonsecure);

endmodule

bind rpk_host_sched rpk_firewall_sched_checker u_firewall_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .nonsecure (nonsecure_q),
    .job_start (job.start),
    .job_params(job.params),
    .key_start (key.start),
    .sweep_req (sweep.req),
    .sweep_kind(sweep.kind)
);

// SEQUENCER
module rpk_firewall_expseq_checker
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   mover_start,
    input logic   mover_busy,
    input instr_t instr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_vault_move_to_unit :
  assert property (mover_start && instr.src.kind == EP_VAULT
      |-> instr.dst.kind inside {EP_PAIR, EP_AI});
  a_vault_never_destination :
  assert property (mover_start |-> instr.dst.kind != EP_VAULT);
  a_mover_start_idle :
  assert property (mover_start |-> !mover_busy);

endmodule

bind rpk_expseq rpk_firewall_expseq_checker u_firewall_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .mover_start(mover_start),
    .mover_busy (mover_busy),
    .instr      (instr)
);

// MOVER
module rpk_firewall_mover_checker
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
#(
    parameter  int unsigned Depth = 4,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic     start,
    input logic     flush,
    input logic     wipe,
    input ep_kind_e src_kind,
    input ep_kind_e src_kind_held,

    input logic            push,
    input logic [PtrW-1:0] tail,
    input logic [PtrW-1:0] head,

    input logic spad_req,
    input logic spad_we
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Transfer kind and the origin of every FIFO word
  logic             vault_transfer_q;
  logic [Depth-1:0] taint_q;

  always_ff @(posedge clk) begin
    if (!rst_n) vault_transfer_q <= 1'b0;
    else if (start && !flush) vault_transfer_q <= src_kind == EP_VAULT;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taint_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (wipe) taint_q[i] <= 1'b0;
        else if (push && tail == PtrW'(i)) taint_q[i] <= src_kind_held == EP_VAULT;
      end
    end
  end

  a_no_spad_write_in_vault_transfer :
  assert property (spad_req && spad_we |-> !vault_transfer_q);
  a_no_vault_word_to_spad :
  assert property (spad_req && spad_we |-> !taint_q[head]);

endmodule

bind rpk_expseq_mover rpk_firewall_mover_checker #(
    .Depth(Depth)
) u_firewall_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .flush        (flush),
    .wipe         (wipe),
    .src_kind     (src_kind),
    .src_kind_held(src_kind_q),
    .push         (push),
    .tail         (tail_q),
    .head         (head_q),
    .spad_req     (spad_req),
    .spad_we      (spad_we)
);
