// Internal widths and command records of the DMA.
package rpk_dma_pkg;
  import rpk_pkg::*;

  // WIDTHS
  localparam int unsigned LineW = AxiAw - 4;  // 16-byte line address
  localparam int unsigned BeatsW = 6;  // up to 33 beats per command
  localparam int unsigned OpLenW = 10;  // operand bytes 0..512
  localparam int unsigned ChunkW = 7;  // 8-byte chunk index, up to 65
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned RecordW = 128;
  localparam int unsigned DescW = 512;
  localparam int unsigned DescBeats = DescW / AxiDw;

  // QUEUE DEPTHS
  localparam int unsigned ReadCmdDepth = 4;
  localparam int unsigned WriteCmdDepth = 2;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);

  // Burst request for the AR or AW generator
  typedef struct packed {
    logic [LineW-1:0]  line;
    logic [BeatsW-1:0] beats;
    logic              nonsecure;
    logic              record;
  } burst_cmd_t;

  // Read-side command, FETCH or LOAD
  typedef struct packed {
    logic              fetch;
    logic [3:0]        offset;
    logic [OpLenW-1:0] len;
    logic [HalfAw-1:0] base;
    logic [LenW-1:0]   words;
  } load_cmd_t;

  // Write-side command, STORE or RECORD
  typedef struct packed {
    logic               record;
    logic [3:0]         offset;
    logic [OpLenW-1:0]  len;
    logic [HalfAw-1:0]  base;
    logic [RecordW-1:0] record_data;
  } store_cmd_t;

  // Byte order reversal of one 64-bit word
  function automatic logic [WordW-1:0] byte_swap(logic [WordW-1:0] value);
    logic [WordW-1:0] swapped;
    for (int k = 0; k < WordW / 8; k++) begin
      swapped[8*k+:8] = value[WordW-8-8*k+:8];
    end
    return swapped;
  endfunction

  // Bytes in the top word of an operand, 1 to 8
  function automatic logic [3:0] top_bytes(logic [OpLenW-1:0] len);
    logic [2:0] below;
    below = 3'(len - OpLenW'(1));
    return {1'b0, below} + 4'd1;
  endfunction

endpackage
