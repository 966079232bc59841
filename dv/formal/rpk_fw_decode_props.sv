// Privilege verdict of the descriptor decode, as immediate assertions.
module rpk_fw_decode_props
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  start,
    input desc_t desc,
    input logic  nonsecure,

    input logic    valid,
    input status_e status,
    input job_t    job
);

  // The proof starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PRIVILEGED DESCRIPTORS
  // Written from the opcode and flag encodings, apart from the decode's own
  // opcode classes.
  logic privileged;

  assign privileged = desc.opcode == 8'h06 || desc.opcode == 8'h07 || desc.opcode == 8'h04
      || (desc.opcode == 8'h03 && desc.flags[2]);

  // Shadow of the decode pipeline, two cycles from start to valid.
  logic       shadow_denied_q;
  logic       verdict_denied_q;
  logic [7:0] shadow_opcode_q;
  logic [7:0] shadow_flags_q;
  logic [2:0] shadow_slot_q;
  logic       restarted_q;

  always_ff @(posedge clk) begin
    if (start) begin
      shadow_denied_q <= nonsecure && privileged;
      shadow_opcode_q <= desc.opcode;
      shadow_flags_q  <= desc.flags;
      shadow_slot_q   <= desc.slot;
    end
    verdict_denied_q <= shadow_denied_q;
    restarted_q      <= start;
  end

  // A descriptor from a non-secure ring that names a key slot, or is a
  // KEY_LOAD or ZEROIZE, never decodes as OK.
  always_comb begin
    if (started_q && rst_n) begin
      assert (!(valid && status == ST_OK && verdict_denied_q));
      assert (!valid || restarted_q || (job.opcode == opcode_e'(shadow_opcode_q)
          && job.flags == shadow_flags_q && job.slot == shadow_slot_q));
    end
  end

endmodule

bind rpk_host_decode rpk_fw_decode_props u_fw_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .desc     (desc),
    .nonsecure(nonsecure),
    .valid    (valid),
    .status   (status),
    .job      (job)
);
