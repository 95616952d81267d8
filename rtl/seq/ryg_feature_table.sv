// =============================================================================
// ryg_feature_table.sv
// Level, mode and template tables of the sequencer
// =============================================================================

module ryg_feature_table
  import ryg_pkg::*;
#(
    parameter int unsigned SlotCount = 3
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                table_write_valid,
    input  table_write_t        table_write,
    input  logic                table_read_valid,
    // A read request carries no data
    // verilator lint_off UNUSEDSIGNAL
    input  table_write_t        table_read,
    // verilator lint_on UNUSEDSIGNAL
    output logic                table_read_data_valid,
    output logic         [31:0] table_read_data,

    // Level and mode lookups
    input  logic         [LevelEntryBits-1:0] sweep_level_select,
    output level_entry_t                      sweep_level_entry,
    input  logic         [LevelEntryBits-1:0] setup_level_select,
    output level_entry_t                      setup_level_entry,
    input  logic         [LevelEntryBits-1:0] job_level_select,
    output level_entry_t                      job_level_entry,
    output mode_entry_t  [     ModeCount-1:0] mode_table,

    // Template lookups
    input  logic       [        SlotCount-1:0][TemplateIndexBits-1:0] slot_index,
    output logic       [        SlotCount-1:0]                        slot_stop,
    input  logic       [TemplateIndexBits-1:0]                        walk_index,
    output tpl_entry_t                                                walk_entry,
    input  logic       [TemplateIndexBits-1:0]                        lookahead_index,
    output logic                                                      lookahead_stop
);

  localparam int unsigned WordBits = 32;
  localparam int unsigned ModeIndexBits = $clog2(ModeCount);

  level_entry_t                      level_q           [ LevelEntries];
  mode_entry_t  [     ModeCount-1:0] mode_q;
  tpl_entry_t                        template_q        [TemplateDepth];
  logic         [ TemplateDepth-1:0] template_stop_q;

  logic         [LevelEntryBits-1:0] level_write_index;
  logic                              level_write;
  logic                              mode_write;
  logic                              template_write;
  level_entry_t                      read_level;
  logic         [      WordBits-1:0] read_word;
  logic         [      WordBits-1:0] read_data_q;
  logic                              read_data_valid_q;

  // Reserved kinds end a template like END
  function automatic logic kind_stops(input logic [3:0] kind);
    return (kind == TplEnd) || (kind > TplDout);
  endfunction

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  assign level_write = table_write_valid && (table_write.table_sel == TableLevel) &&
      (table_write.index < TemplateIndexBits'(LevelEntries));
  assign level_write_index = table_write.index[LevelEntryBits-1:0];
  assign mode_write = table_write_valid && (table_write.table_sel == TableMode) &&
      (table_write.index < TemplateIndexBits'(ModeCount));
  assign template_write = table_write_valid && (table_write.table_sel == TableTemplate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < LevelEntries; i++) begin
        level_q[i] <= '0;
      end
    end else if (level_write) begin
      if (table_write.word) begin
        level_q[level_write_index].const_bits <= table_write.data[7:0];
        level_q[level_write_index].min_offset <= $signed(table_write.data[15:8]);
        level_q[level_write_index].max_offset <= $signed(table_write.data[23:16]);
      end else begin
        level_q[level_write_index].change_start <= table_write.data[6:0];
        level_q[level_write_index].read_start   <= table_write.data[14:8];
        level_q[level_write_index].encoding     <= encoding_e'(table_write.data[17:16]);
        level_q[level_write_index].field_width  <= table_write.data[23:20];
        level_q[level_write_index].bit_pos      <= table_write.data[26:24];
        level_q[level_write_index].polarity     <= table_write.data[31];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
    end else if (mode_write) begin
      mode_q[table_write.index[ModeIndexBits-1:0]].start_start <= table_write.data[6:0];
      mode_q[table_write.index[ModeIndexBits-1:0]].end_start   <= table_write.data[14:8];
    end
  end

  // An empty table is all END, so every stop flag resets high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < TemplateDepth; i++) begin
        template_q[i] <= '0;
      end
      template_stop_q <= '1;
    end else if (template_write) begin
      template_q[table_write.index]      <= table_write.data[15:0];
      template_stop_q[table_write.index] <= kind_stops(table_write.data[15:12]);
    end
  end

  // ---------------------------------------------------------------------------
  // Readback, one cycle after the request
  // ---------------------------------------------------------------------------
  always_comb begin
    read_word = '0;
    case (table_read.table_sel)
      TableLevel: begin
        if (table_read.word) begin
          read_word[7:0]   = read_level.const_bits;
          read_word[15:8]  = $unsigned(read_level.min_offset);
          read_word[23:16] = $unsigned(read_level.max_offset);
        end else begin
          read_word[6:0]   = read_level.change_start;
          read_word[14:8]  = read_level.read_start;
          read_word[17:16] = read_level.encoding;
          read_word[23:20] = read_level.field_width;
          read_word[26:24] = read_level.bit_pos;
          read_word[31]    = read_level.polarity;
        end
      end
      TableMode: begin
        if (table_read.index < TemplateIndexBits'(ModeCount)) begin
          read_word[6:0]  = mode_q[table_read.index[ModeIndexBits-1:0]].start_start;
          read_word[14:8] = mode_q[table_read.index[ModeIndexBits-1:0]].end_start;
        end
      end
      TableTemplate: begin
        read_word = WordBits'(template_q[table_read.index]);
      end
      default: begin
        read_word = '0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_valid_q <= 1'b0;
      read_data_q       <= '0;
    end else begin
      read_data_valid_q <= table_read_valid;
      if (table_read_valid) begin
        read_data_q <= read_word;
      end
    end
  end

  assign table_read_data_valid = read_data_valid_q;
  assign table_read_data       = read_data_q;

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  // Indices past the table read as zero
  always_comb begin
    read_level        = '0;
    sweep_level_entry = '0;
    setup_level_entry = '0;
    job_level_entry   = '0;
    for (int unsigned i = 0; i < LevelEntries; i++) begin
      if (table_read.index == TemplateIndexBits'(i)) begin
        read_level = level_q[i];
      end
      if (sweep_level_select == LevelEntryBits'(i)) begin
        sweep_level_entry = level_q[i];
      end
      if (setup_level_select == LevelEntryBits'(i)) begin
        setup_level_entry = level_q[i];
      end
      if (job_level_select == LevelEntryBits'(i)) begin
        job_level_entry = level_q[i];
      end
    end
  end

  assign mode_table = mode_q;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      slot_stop[slot] = template_stop_q[slot_index[slot]];
    end
  end

  assign walk_entry     = template_q[walk_index];
  assign lookahead_stop = template_stop_q[lookahead_index];

endmodule
