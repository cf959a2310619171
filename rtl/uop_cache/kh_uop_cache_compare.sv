// Micro-op cache row compare

module kh_uop_cache_compare
  import kh_safety_pkg::*;
#(
    parameter int unsigned WIDTH  = 736,
    parameter int unsigned GROUPS = 1
) (
    input  logic [          WIDTH-1:0] row,
    input  logic                       background,
    output logic                       mismatch,
    output logic [   MAINT_GROUPS-1:0] groups,
    output logic [MAINT_BIT_WIDTH-1:0] bit_index
);

  localparam int unsigned GROUP_WIDTH = WIDTH / GROUPS;
  localparam int unsigned CHUNK_WIDTH = 32;
  localparam int unsigned CHUNK_INDEX_WIDTH = $clog2(CHUNK_WIDTH);
  localparam int unsigned CHUNKS = (WIDTH + CHUNK_WIDTH - 1) / CHUNK_WIDTH;

  logic [CHUNKS*CHUNK_WIDTH-1:0] difference;

  assign difference = (CHUNKS * CHUNK_WIDTH)'(row ^ {WIDTH{background}});
  assign mismatch   = |difference;

  // Groups with a differing bit
  always_comb begin
    groups = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      groups[group] = |difference[group*GROUP_WIDTH+:GROUP_WIDTH];
    end
  end

  // Lowest differing bit: the lowest bit of each 32-bit chunk, then the lowest chunk
  logic [CHUNKS-1:0]                        chunk_any;
  logic [CHUNKS-1:0][CHUNK_INDEX_WIDTH-1:0] chunk_lowest;
  logic [CHUNKS-1:0]                        chunk_first;

  always_comb begin
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_any[chunk]    = |difference[chunk*CHUNK_WIDTH+:CHUNK_WIDTH];
      chunk_lowest[chunk] = '0;
      for (int position = CHUNK_WIDTH - 1; position >= 0; position--) begin
        if (difference[chunk*CHUNK_WIDTH+position]) begin
          chunk_lowest[chunk] = CHUNK_INDEX_WIDTH'(position);
        end
      end
    end
  end

  assign chunk_first = chunk_any & (~chunk_any + 1'b1);

  always_comb begin
    bit_index = '0;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      if (chunk_first[chunk]) begin
        bit_index |= MAINT_BIT_WIDTH'(chunk * CHUNK_WIDTH) | MAINT_BIT_WIDTH'(chunk_lowest[chunk]);
      end
    end
  end

endmodule
