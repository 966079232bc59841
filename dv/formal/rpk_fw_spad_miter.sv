// Two scratchpads on the same inputs except the key-manager data, for the firewall proofs.
module rpk_fw_spad_miter
  import rpk_pkg::*;
#(
    parameter bit Declassify = 1'b0  // key words agree in parity, zero and bit length
) (
    input logic clk,
    input logic rst_n,

    input logic              dma_req,
    input logic              dma_we,
    input logic [HalfAw-1:0] dma_addr,
    input logic [ WordW-1:0] dma_wdata,

    input logic              seq_req,
    input logic              seq_we,
    input logic [SpadAw-1:0] seq_addr,
    input logic [ WordW-1:0] seq_wdata,

    input logic             sweep_req,
    input sweep_e           sweep_kind,
    input logic [SlotW-1:0] sweep_slot,

    input logic             key_start,
    input logic [SlotW-1:0] key_slot,
    input key_type_e        key_kind,
    input logic [ LenW-1:0] key_words,
    input logic             key_prime,
    input logic             key_abort,

    input logic             km_valid,
    input logic             km_last,
    input logic [WordW-1:0] km_data_a,
    input logic [WordW-1:0] km_data_b
);

  // Each bank keeps FormalDepth rows, and the bank address wraps onto them.
  localparam int unsigned FormalDepth = 2;

  // COPIES
  rpk_spad_if #(.Aw(HalfAw)) dma_a ();
  rpk_spad_if #(.Aw(HalfAw)) dma_b ();
  rpk_spad_if seq_a ();
  rpk_spad_if seq_b ();
  rpk_sweep_if sweep_a ();
  rpk_sweep_if sweep_b ();
  rpk_key_if key_a ();
  rpk_key_if key_b ();

  logic km_req_a;
  logic km_req_b;
  logic km_ready_a;
  logic km_ready_b;

  rpk_spad u_copy_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_port(dma_a),
      .seq_port(seq_a),
      .sweep   (sweep_a),
      .key     (key_a),
      .km_req  (km_req_a),
      .km_valid(km_valid),
      .km_ready(km_ready_a),
      .km_data (km_data_a),
      .km_last (km_last)
  );

  rpk_spad u_copy_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_port(dma_b),
      .seq_port(seq_b),
      .sweep   (sweep_b),
      .key     (key_b),
      .km_req  (km_req_b),
      .km_valid(km_valid),
      .km_ready(km_ready_b),
      .km_data (km_data_b),
      .km_last (km_last)
  );

  defparam u_copy_a.g_bank[0].u_ram.Depth = FormalDepth;
  defparam u_copy_a.g_bank[1].u_ram.Depth = FormalDepth;
  defparam u_copy_a.g_bank[2].u_ram.Depth = FormalDepth;
  defparam u_copy_a.g_bank[3].u_ram.Depth = FormalDepth;
  defparam u_copy_b.g_bank[0].u_ram.Depth = FormalDepth;
  defparam u_copy_b.g_bank[1].u_ram.Depth = FormalDepth;
  defparam u_copy_b.g_bank[2].u_ram.Depth = FormalDepth;
  defparam u_copy_b.g_bank[3].u_ram.Depth = FormalDepth;

  // SHARED INPUTS
  always_comb begin
    dma_a.req    = dma_req;
    dma_a.we     = dma_we;
    dma_a.addr   = dma_addr;
    dma_a.wdata  = dma_wdata;
    dma_b.req    = dma_req;
    dma_b.we     = dma_we;
    dma_b.addr   = dma_addr;
    dma_b.wdata  = dma_wdata;

    seq_a.req    = seq_req;
    seq_a.we     = seq_we;
    seq_a.addr   = seq_addr;
    seq_a.wdata  = seq_wdata;
    seq_b.req    = seq_req;
    seq_b.we     = seq_we;
    seq_b.addr   = seq_addr;
    seq_b.wdata  = seq_wdata;

    sweep_a.req  = sweep_req;
    sweep_a.kind = sweep_kind;
    sweep_a.slot = sweep_slot;
    sweep_b.req  = sweep_req;
    sweep_b.kind = sweep_kind;
    sweep_b.slot = sweep_slot;

    key_a.start  = key_start;
    key_a.slot   = key_slot;
    key_a.kind   = key_kind;
    key_a.words  = key_words;
    key_a.prime  = key_prime;
    key_a.abort  = key_abort;
    key_b.start  = key_start;
    key_b.slot   = key_slot;
    key_b.kind   = key_kind;
    key_b.words  = key_words;
    key_b.prime  = key_prime;
    key_b.abort  = key_abort;
  end

  // ENVIRONMENT
  // The proof starts in reset, and reset may come back at any time.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Host rules of the sweep and key interfaces, as the host meets them.
  always_comb begin
    assume (!(sweep_req && sweep_a.busy));
    assume (!(key_start && key_a.busy));
  end

  // Optional declassification of what the load checks and the header see.
  function automatic logic [KeyEbitsW-1:0] bit_length(logic [WordW-1:0] word);
    logic [KeyEbitsW-1:0] length;
    length = '0;
    for (int i = 0; i < WordW; i++) begin
      if (word[i]) length = KeyEbitsW'(i + 1);
    end
    return length;
  endfunction

  if (Declassify) begin : g_declassify
    always_comb begin
      assume (km_data_a[0] == km_data_b[0]);
      assume (bit_length(km_data_a) == bit_length(km_data_b));
    end
  end

  // VAULT REQUESTS IN FLIGHT
  // A sequencer request to the vault may be granted in one copy and not in
  // the other, so its grant and its return are left out.
  logic                   seq_vault_req;
  logic [PortReadLat-1:0] seq_vault_pipe_q;

  assign seq_vault_req = seq_req && seq_addr[SpadAw-1];

  // Cleared in reset like the scratchpad's own read pipe, which drops a read
  // granted before the reset.
  always_ff @(posedge clk) begin
    if (!rst_n) seq_vault_pipe_q <= '0;
    else seq_vault_pipe_q <= {seq_vault_pipe_q[PortReadLat-2:0], seq_vault_req};
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (dma_a.gnt == dma_b.gnt);
      assert (dma_a.rvalid == dma_b.rvalid);
      assert (dma_a.rdata == dma_b.rdata);
      assert (sweep_a.busy == sweep_b.busy);
      assert (sweep_a.boot_done == sweep_b.boot_done);
      assert (seq_vault_req || seq_a.gnt == seq_b.gnt);
      assert (seq_vault_pipe_q[PortReadLat-1] || seq_a.rvalid == seq_b.rvalid);
      assert (seq_vault_pipe_q[PortReadLat-1] || seq_a.rdata == seq_b.rdata);
    end
  end

  if (Declassify) begin : g_declassified_outputs
    always_comb begin
      if (started_q) begin
        assert (km_req_a == km_req_b);
        assert (km_ready_a == km_ready_b);
        assert (key_a.busy == key_b.busy);
        assert (key_a.done == key_b.done);
        assert (key_a.ok == key_b.ok);
        assert (key_a.ebits == key_b.ebits);
        assert (seq_a.gnt == seq_b.gnt);
        assert (seq_a.rvalid == seq_b.rvalid);
      end
    end
  end

  // WORKING-BANK INPUTS
  // Equal inputs on every working bank cycle make equal contents at any
  // depth, which covers the rows that the reduced banks fold together.
  for (genvar b = 0; b < 2; b++) begin : g_work_inputs
    always_comb begin
      if (started_q) begin
        assert (u_copy_a.bank_ce[b] == u_copy_b.bank_ce[b]);
        assert (u_copy_a.bank_we[b] == u_copy_b.bank_we[b]);
        assert (!u_copy_a.bank_ce[b] || u_copy_a.bank_addr[b] == u_copy_b.bank_addr[b]);
        assert (!u_copy_a.bank_we[b] || u_copy_a.bank_wdata[b] == u_copy_b.bank_wdata[b]);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The induction step starts from any state, so the copies are tied
  // together here: the same sweep, and the same working-bank rows once the
  // reset sweep has passed them. Read registers follow within the depth.
  logic sweep_equal;
  logic boot_run;

  assign sweep_equal = u_copy_a.sweep_busy_q == u_copy_b.sweep_busy_q
      && u_copy_a.sweep_run_q == u_copy_b.sweep_run_q
      && u_copy_a.sweep_slot_q == u_copy_b.sweep_slot_q
      && u_copy_a.sweep_count_q == u_copy_b.sweep_count_q
      && u_copy_a.boot_done_q == u_copy_b.boot_done_q;
  assign boot_run = u_copy_a.sweep_busy_q && u_copy_a.sweep_run_q == 2'd0;  // RUN_BOOT

  always_comb begin
    if (started_q) begin
      assert (sweep_equal);
      assert (u_copy_a.boot_done_q || boot_run);
      for (int r = 0; r < FormalDepth; r++) begin
        if (u_copy_a.boot_done_q || u_copy_a.sweep_count_q > BankAw'(r)) begin
          assert (u_copy_a.g_bank[0].u_ram.mem[r] == u_copy_b.g_bank[0].u_ram.mem[r]);
          assert (u_copy_a.g_bank[1].u_ram.mem[r] == u_copy_b.g_bank[1].u_ram.mem[r]);
        end
      end
    end
  end

  // With declassified key words the load control runs alike in both copies.
  if (Declassify) begin : g_declassified_invariants
    logic key_equal;

    assign key_equal = u_copy_a.key_state_q == u_copy_b.key_state_q
        && u_copy_a.key_slot_q == u_copy_b.key_slot_q
        && u_copy_a.key_kind_q == u_copy_b.key_kind_q
        && u_copy_a.key_words_q == u_copy_b.key_words_q
        && u_copy_a.key_prime_q == u_copy_b.key_prime_q
        && u_copy_a.key_fail_q == u_copy_b.key_fail_q
        && u_copy_a.key_ok_q == u_copy_b.key_ok_q
        && u_copy_a.km_req_q == u_copy_b.km_req_q
        && u_copy_a.field_q == u_copy_b.field_q
        && u_copy_a.field_left_q == u_copy_b.field_left_q
        && u_copy_a.field_first_q == u_copy_b.field_first_q
        && u_copy_a.key_offset_q == u_copy_b.key_offset_q
        && u_copy_a.stage_valid_q == u_copy_b.stage_valid_q
        && u_copy_a.stage_offset_q == u_copy_b.stage_offset_q
        && u_copy_a.stage_odd_q == u_copy_b.stage_odd_q
        && u_copy_a.stage_top_q == u_copy_b.stage_top_q
        && u_copy_a.stage_e_q == u_copy_b.stage_e_q
        && u_copy_a.piece_valid_q == u_copy_b.piece_valid_q
        && u_copy_a.ebits_q == u_copy_b.ebits_q
        && u_copy_a.ebits_next == u_copy_b.ebits_next
        && u_copy_a.stage_data_q[0] == u_copy_b.stage_data_q[0]
        && bit_length(u_copy_a.stage_data_q) == bit_length(u_copy_b.stage_data_q)
        && u_copy_a.g_bank_in[2].g_vault.latch_dirty_q == u_copy_b.g_bank_in[2].g_vault.latch_dirty_q
        && u_copy_a.g_bank_in[3].g_vault.latch_dirty_q == u_copy_b.g_bank_in[3].g_vault.latch_dirty_q;

    always_comb begin
      if (started_q) assert (key_equal);
    end
  end

endmodule
