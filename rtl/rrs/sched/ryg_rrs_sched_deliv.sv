// =============================================================================
// ryg_rrs_sched_deliv.sv
// Credits, delivery tags and verdict matching
// =============================================================================

module ryg_rrs_sched_deliv
  import ryg_rrs_pkg::*;
  import ryg_rrs_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoder credits and verdicts
    input logic                llr_credit,
    input logic                vrd_valid,
    input logic [ TagBits-1:0] vrd_tag,
    input logic                vrd_pass,
    input logic [InfoBits-1:0] vrd_info,

    // Context views
    input ctx_view_t [CtxCount-1:0] views,

    // Delivery life
    input logic                take_valid,
    input logic [ CtxBits-1:0] take_ctx,
    input logic                first_beat_valid,
    input logic [ CtxBits-1:0] first_beat_ctx,
    input logic                ended_valid,
    input logic [ TagBits-1:0] ended_tag,
    input logic                flush,
    input logic [TagCount-1:0] release_tags,
    input logic [TagCount-1:0] keep_tags,

    // Allocation view
    output logic                  credit_ok,
    output logic                  tag_ok,
    output logic [   TagBits-1:0] free_tag,
    output logic                  settle_busy,
    output logic                  settle_fire,
    output logic [  CtxCount-1:0] tag_drop,
    output logic [CreditBits-1:0] credits,
    output logic [  TagCount-1:0] tags_reserved,

    // Verdict outcome
    output logic                match_valid,
    output logic [ CtxBits-1:0] match_ctx,
    output logic                match_pass,
    output logic [InfoBits-1:0] match_info,
    output logic                verdict_late,
    output logic                verdict_stray
);

  localparam logic [CreditBits-1:0] CreditSaturate = '1;
  localparam int unsigned SumBits = CreditBits + 2;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic [CreditBits-1:0]              credits_q;
  // Credits of settled deliveries that sent no beat go back to the count a
  // cycle later, which keeps the end of a request out of the count's path
  logic [  TagCount-1:0]              credit_back_d;
  logic [  TagCount-1:0]              credit_back_q;
  logic [  TagCount-1:0]              reserved_q;
  logic [  TagCount-1:0]              beat_q;
  logic [  TagCount-1:0]              ended_q;
  logic [  TagCount-1:0]              settle_q;
  logic [  TagCount-1:0]              keep_q;
  logic [  TagCount-1:0][CtxBits-1:0] owner_q;
  logic [SettleBits-1:0]              settle_count_q;
  logic [  TagCount-1:0]              reserved_d;
  logic [  TagCount-1:0]              beat_d;
  logic [  TagCount-1:0]              ended_d;
  logic [  TagCount-1:0]              settle_d;
  logic [  TagCount-1:0]              keep_d;
  logic [  TagCount-1:0][CtxBits-1:0] owner_d;
  logic [   SumBits-1:0]              credit_sum;
  logic                               verdict_owned;
  logic [   CtxBits-1:0]              verdict_ctx;

  // ---------------------------------------------------------------------------
  // Allocation view
  // ---------------------------------------------------------------------------
  always_comb begin
    free_tag = '0;
    for (int t = TagCount - 1; t >= 0; t--) begin
      if (!reserved_q[t]) free_tag = TagBits'(t);
    end
  end

  assign tag_ok = !(&reserved_q);
  assign credit_ok = (credits_q != '0);
  assign settle_busy = (|settle_q) || (settle_count_q != '0);
  assign settle_fire = (settle_count_q == SettleBits'(1));
  assign credits = credits_q;
  assign tags_reserved = reserved_q;

  // ---------------------------------------------------------------------------
  // Verdict classes
  // ---------------------------------------------------------------------------
  assign verdict_ctx = owner_q[vrd_tag];
  assign verdict_owned = (views[verdict_ctx].phase == CtxVerdict) &&
      views[verdict_ctx].tag_valid && (views[verdict_ctx].tag == vrd_tag);

  always_comb begin
    match_valid   = 1'b0;
    verdict_late  = 1'b0;
    verdict_stray = 1'b0;
    if (vrd_valid) begin
      if (reserved_q[vrd_tag] && ended_q[vrd_tag] && verdict_owned) begin
        match_valid = 1'b1;
      end else if (reserved_q[vrd_tag] && ended_q[vrd_tag]) begin
        verdict_late = 1'b1;
      end else begin
        verdict_stray = 1'b1;
      end
    end
  end

  assign match_ctx  = verdict_ctx;
  assign match_pass = vrd_pass;
  assign match_info = vrd_info;

  // ---------------------------------------------------------------------------
  // Tag table
  // ---------------------------------------------------------------------------
  always_comb begin
    reserved_d = reserved_q;
    beat_d = beat_q;
    ended_d = ended_q;
    settle_d = settle_q;
    keep_d = keep_q;
    owner_d = owner_q;
    credit_sum = SumBits'(credits_q) + SumBits'(llr_credit) + SumBits'($countones(credit_back_q));
    credit_back_d = '0;
    tag_drop = '0;

    // First beat
    for (int t = 0; t < TagCount; t++) begin
      if (first_beat_valid && reserved_q[t] && !beat_q[t] && !ended_q[t] &&
          owner_q[t] == first_beat_ctx) begin
        beat_d[t] = 1'b1;
      end
    end

    // Last or closing beat sent on the LLR stream
    if (ended_valid) begin
      ended_d[ended_tag] = 1'b1;
      beat_d[ended_tag]  = 1'b1;
    end

    // Verdicts free their tag
    if (match_valid || verdict_late) begin
      reserved_d[vrd_tag] = 1'b0;
      settle_d[vrd_tag]   = 1'b0;
    end

    // Cut and ended deliveries wait for late first-beat reports. One that sent a
    // beat keeps its tag, which its last or closing beat marks ended.
    for (int t = 0; t < TagCount; t++) begin
      if (release_tags[t] && reserved_d[t]) begin
        settle_d[t] = 1'b1;
        keep_d[t]   = 1'b0;
      end else if (keep_tags[t] && reserved_d[t]) begin
        settle_d[t] = 1'b1;
        keep_d[t]   = 1'b1;
      end
    end

    if (settle_fire) begin
      for (int t = 0; t < TagCount; t++) begin
        if (settle_q[t] && !release_tags[t] && !keep_tags[t]) begin
          settle_d[t] = 1'b0;
          if (!reserved_d[t]) begin
            settle_d[t] = 1'b0;
          end else if (beat_d[t]) begin
            if (keep_q[t] && views[owner_q[t]].tag_valid && views[owner_q[t]].tag == TagBits'(t)) begin
              tag_drop[owner_q[t]] = 1'b1;
            end
          end else if (!keep_q[t]) begin
            reserved_d[t]    = 1'b0;
            credit_back_d[t] = 1'b1;
          end
        end
      end
    end

    // Take, last so that settling does not wait for the pick. A tag that a
    // view holds, ends or settles is reserved and a take reserves a free one,
    // so the order changes no outcome.
    if (take_valid) begin
      reserved_d[free_tag] = 1'b1;
      beat_d[free_tag]     = 1'b0;
      ended_d[free_tag]    = 1'b0;
      settle_d[free_tag]   = 1'b0;
      keep_d[free_tag]     = 1'b0;
      owner_d[free_tag]    = take_ctx;
      credit_sum           = credit_sum - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q     <= '0;
      credit_back_q <= '0;
      reserved_q    <= '0;
      beat_q        <= '0;
      ended_q       <= '0;
      settle_q      <= '0;
      keep_q        <= '0;
      owner_q       <= '0;
    end else begin
      credits_q  <= (credit_sum > SumBits'(CreditSaturate)) ? CreditSaturate :
          credit_sum[CreditBits-1:0];
      credit_back_q <= credit_back_d;
      reserved_q <= reserved_d;
      beat_q <= beat_d;
      ended_q <= ended_d;
      settle_q <= settle_d;
      keep_q <= keep_d;
      owner_q <= owner_d;
    end
  end

  // Restarted by every flush and every release, so reports of beats taken
  // before the flush cycle land before the credits are settled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (flush || (|release_tags) || (|keep_tags)) begin
      settle_count_q <= SettleBits'(SettleCycles);
    end else if (settle_count_q != '0) begin
      settle_count_q <= settle_count_q - 1'b1;
    end
  end

endmodule
