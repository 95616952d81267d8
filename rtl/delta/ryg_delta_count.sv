// =============================================================================
// ryg_delta_count.sv
// Popcounts by class and per-read count accumulation
// =============================================================================

module ryg_delta_count
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Stage 2
    input stage_t                          s2_stage,
    input cell_masks_t                     s2_masks,
    input logic        [HalfClassBits-1:0] s2_class,

    // End of read, stage 3
    output logic                       end_valid,
    output logic         [TagBits-1:0] end_tag,
    output logic                       end_error,
    output read_counts_t               end_counts
);

  localparam int unsigned Counts = 12;

  typedef enum int unsigned {
    CountConducting  = 0,
    CountFlipBacks   = 1,
    CountToggles     = 2,
    CountBinnedA     = 3,
    CountBinnedB     = 4,
    CountBinnedOther = 5,
    CountLastA       = 6,
    CountLastB       = 7,
    CountLastOther   = 8,
    CountAboveA      = 9,
    CountAboveB      = 10,
    CountAboveOther  = 11
  } count_e;

  // ---------------------------------------------------------------------------
  // Class masks
  // ---------------------------------------------------------------------------
  logic [BeatBits-1:0] class_a;
  logic [BeatBits-1:0] class_b;
  logic [BeatBits-1:0] class_other;

  always_comb begin
    for (int i = 0; i < BeatBits; i++) begin
      class_a[i]     = (s2_class[ClassBits*i+:ClassBits] == ClassA);
      class_b[i]     = (s2_class[ClassBits*i+:ClassBits] == ClassB);
      class_other[i] = s2_class[ClassBits*i+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Popcounts, registered into stage 3
  // ---------------------------------------------------------------------------
  logic   [Counts-1:0][BeatBits-1:0] count_bits;
  logic   [Counts-1:0][ PopBits-1:0] beat_counts;
  logic   [Counts-1:0][ PopBits-1:0] s3_counts_q;
  stage_t                            s3_stage_q;

  always_comb begin
    count_bits[CountConducting]  = s2_masks.conduct;
    count_bits[CountFlipBacks]   = s2_masks.flip;
    count_bits[CountToggles]     = s2_masks.toggle;
    count_bits[CountBinnedA]     = s2_masks.binned & class_a;
    count_bits[CountBinnedB]     = s2_masks.binned & class_b;
    count_bits[CountBinnedOther] = s2_masks.binned & class_other;
    count_bits[CountLastA]       = s2_masks.last & class_a;
    count_bits[CountLastB]       = s2_masks.last & class_b;
    count_bits[CountLastOther]   = s2_masks.last & class_other;
    count_bits[CountAboveA]      = s2_masks.above & class_a;
    count_bits[CountAboveB]      = s2_masks.above & class_b;
    count_bits[CountAboveOther]  = s2_masks.above & class_other;
  end

  for (genvar k = 0; k < Counts; k++) begin : g_popcount
    ryg_popcount64 u_popcount (
        .bits (count_bits[k]),
        .count(beat_counts[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_stage_q <= '0;
    end else begin
      s3_stage_q.valid <= s2_stage.valid && !flush;
      if (s2_stage.valid) begin
        s3_stage_q.tag   <= s2_stage.tag;
        s3_stage_q.last  <= s2_stage.last;
        s3_stage_q.error <= s2_stage.error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_stage.valid) begin
      s3_counts_q <= beat_counts;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulation over the burst
  // ---------------------------------------------------------------------------
  logic [Counts-1:0][CellCountBits-1:0] total_q;
  logic [Counts-1:0][CellCountBits-1:0] total_next;
  logic                                 fresh_q;

  always_comb begin
    for (int k = 0; k < Counts; k++) begin
      total_next[k] = (fresh_q ? '0 : total_q[k]) + CellCountBits'(s3_counts_q[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else if (flush) begin
      fresh_q <= 1'b1;
    end else if (s3_stage_q.valid) begin
      fresh_q <= s3_stage_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_stage_q.valid) begin
      total_q <= total_next;
    end
  end

  assign end_valid               = s3_stage_q.valid && s3_stage_q.last && !flush;
  assign end_tag                 = s3_stage_q.tag;
  assign end_error               = s3_stage_q.error;

  assign end_counts.conducting   = total_next[CountConducting];
  assign end_counts.flip_backs   = total_next[CountFlipBacks];
  assign end_counts.toggles      = total_next[CountToggles];
  assign end_counts.binned_a     = total_next[CountBinnedA];
  assign end_counts.binned_b     = total_next[CountBinnedB];
  assign end_counts.binned_other = total_next[CountBinnedOther];
  assign end_counts.last_a       = total_next[CountLastA];
  assign end_counts.last_b       = total_next[CountLastB];
  assign end_counts.last_other   = total_next[CountLastOther];
  assign end_counts.above_a      = total_next[CountAboveA];
  assign end_counts.above_b      = total_next[CountAboveB];
  assign end_counts.above_other  = total_next[CountAboveOther];

endmodule
