// =============================================================================
// ryg_delta_cell_logic.sv
// Next state and count masks of the 64 cells of a beat
// =============================================================================

module ryg_delta_cell_logic
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input  logic        [     BeatBits-1:0] conduct,
    input  logic        [HalfStateBits-1:0] state_old,
    input  cell_ctrl_t                      ctrl,
    output logic        [HalfStateBits-1:0] state_new,
    output cell_masks_t                     masks,
    output logic        [     BeatBits-1:0] level_write
);

  always_comb begin
    masks         = '0;
    masks.conduct = conduct;
    level_write   = '0;
    state_new     = '0;

    for (int i = 0; i < BeatBits; i++) begin
      cell_state_t old_state;
      cell_kind_e  kind;
      logic        run_before;
      logic        seen_here;
      logic        binned;

      // First read of the page ignores what is stored
      if (ctrl.first_of_page) begin
        old_state = '{kind: KindNever, raw: 1'b0};
      end else begin
        old_state = cell_state_t'(state_old[StateBits*i+:StateBits]);
      end

      // Flip-back and toggle against the previous read
      if (ctrl.first_of_level && !ctrl.first_of_page && !ctrl.bisect) begin
        masks.flip[i] = ctrl.descending ? (!old_state.raw && conduct[i]) :
            (old_state.raw && !conduct[i]);
      end
      masks.toggle[i] = ctrl.repeat_later && (old_state.raw != conduct[i]);

      // Binning
      binned = 1'b0;
      run_before = (old_state.kind == KindRun) ||
          ((old_state.kind == KindSeen) && ctrl.first_of_level);
      seen_here = (old_state.kind == KindSeen) && !ctrl.first_of_level;

      if (ctrl.descending) begin
        if (old_state.kind == KindBinned) begin
          kind = KindBinned;
        end else if (run_before) begin
          if (conduct[i]) begin
            kind = KindSeen;
          end else if (ctrl.last_of_level) begin
            kind   = KindBinned;
            binned = 1'b1;
          end else begin
            kind = KindRun;
          end
        end else if (seen_here) begin
          kind = KindSeen;
        end else begin
          kind = conduct[i] ? KindSeen : KindNever;
        end
        level_write[i] = conduct[i];
      end else begin
        if (old_state.kind == KindNever) begin
          kind   = conduct[i] ? KindBinned : KindNever;
          binned = conduct[i] && !ctrl.bisect;
        end else begin
          kind = KindBinned;
        end
        level_write[i] = binned;
      end

      masks.binned[i] = binned;
      masks.last[i] = ctrl.descending && ctrl.last_of_page && (kind == KindSeen);
      masks.above[i] = !ctrl.bisect && ctrl.last_of_page && (kind == KindNever);
      state_new[StateBits*i+:StateBits] = {kind, conduct[i]};
    end
  end

endmodule
