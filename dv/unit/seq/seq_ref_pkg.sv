// =============================================================================
// seq_ref_pkg.sv
// Reference model of the command sequencer
// =============================================================================

package seq_ref_pkg;

  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and codes from the interface specification
  // ---------------------------------------------------------------------------
  localparam int LevelCount = 26;
  localparam int ModeTableCount = 4;
  localparam int TemplateCount = 128;

  localparam int KindEnd = 0;
  localparam int KindCmd = 1;
  localparam int KindAddr = 2;
  localparam int KindAddrCol = 3;
  localparam int KindAddrRow = 4;
  localparam int KindDin = 5;
  localparam int KindDinOffset = 6;
  localparam int KindWait = 7;
  localparam int KindWaitRb = 8;
  localparam int KindTiming = 9;
  localparam int KindDout = 10;

  localparam int PhyKindCmd = 0;
  localparam int PhyKindAddr = 1;
  localparam int PhyKindDin = 2;
  localparam int PhyKindDout = 3;
  localparam int PhyKindWait = 4;
  localparam int PhyKindWaitRb = 5;
  localparam int PhyKindTiming = 6;

  // ---------------------------------------------------------------------------
  // Expected PHY entry with its side effects
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [20:0] entry;
    bit          restore;
    bit          set_pending;
    bit          clear_pending;
    int          request;
  } expect_t;

  typedef struct {
    bit valid;
    int target;
    int mode;
    int level;
  } pending_t;

  // ---------------------------------------------------------------------------
  // Offset byte, computed bit by bit
  // ---------------------------------------------------------------------------
  function automatic int encode_offset(int offset, int encoding, int width, int position,
                                       int constant);
    int mask;
    int field;
    int magnitude;
    int result;
    mask = 0;
    for (int bit_index = position; bit_index < position + width; bit_index++) begin
      if (bit_index < 8) begin
        mask |= 1 << bit_index;
      end
    end
    case (encoding)
      1: begin
        magnitude = (offset < 0) ? -offset : offset;
        field = magnitude % (1 << (width - 1));
        if (offset < 0) begin
          field += 1 << (width - 1);
        end
      end
      2: field = (offset + (1 << (width - 1))) & ((1 << width) - 1);
      default: field = offset & ((1 << width) - 1);
    endcase
    result = (constant & ~mask) | ((field << position) & mask);
    return result & 'hFF;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables and pending restore
  // ---------------------------------------------------------------------------
  class seq_model;
    logic     [31:0] level_word0  [    LevelCount];
    logic     [31:0] level_word1  [    LevelCount];
    logic     [31:0] mode_word    [ModeTableCount];
    logic     [31:0] template_word[ TemplateCount];
    pending_t        pending;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (level_word0[i]) begin
        level_word0[i] = '0;
        level_word1[i] = '0;
      end
      foreach (mode_word[i]) mode_word[i] = '0;
      foreach (template_word[i]) template_word[i] = '0;
      pending = '{valid: 0, target: 0, mode: 0, level: 0};
    endfunction

    // Defined bits of each register image
    function void write(int table_sel, int index, int word, logic [31:0] data);
      case (table_sel)
        0: begin
          if (index < LevelCount) begin
            if (word != 0) level_word1[index] = data & 32'h00FF_FFFF;
            else level_word0[index] = data & 32'h87F3_7F7F;
          end
        end
        1: if (index < ModeTableCount) mode_word[index] = data & 32'h0000_7F7F;
        2: template_word[index] = data & 32'h0000_FFFF;
        default: ;
      endcase
    endfunction

    function logic [31:0] read(int table_sel, int index, int word);
      case (table_sel)
        0: begin
          if (index >= LevelCount) return '0;
          return (word != 0) ? level_word1[index] : level_word0[index];
        end
        1: return (index < ModeTableCount) ? mode_word[index] : '0;
        2: return template_word[index];
        default: return '0;
      endcase
    endfunction

    function int change_start(int level);
      if (level >= LevelCount) return 0;
      return int'(level_word0[level][6:0]);
    endfunction

    function int read_start(int level);
      if (level >= LevelCount) return 0;
      return int'(level_word0[level][14:8]);
    endfunction

    function int start_start(int mode);
      return int'(mode_word[mode][6:0]);
    endfunction

    function int end_start(int mode);
      return int'(mode_word[mode][14:8]);
    endfunction

    function int offset_byte(int level, int offset);
      int encoding;
      if (level >= LevelCount) return 0;
      encoding = int'(level_word0[level][17:16]);
      if (encoding == 3) encoding = 0;
      return encode_offset(
          offset,
          encoding,
          int'(level_word0[level][23:20]),
          int'(level_word0[level][26:24]),
          int'(level_word1[level][7:0])
      );
    endfunction

    // One template from its first entry to END, a reserved kind or 128 entries
    function int walk(int start, int target, int offset_value, seq_req_t req, bit restore,
                      bit set_pending, int request, ref expect_t list[$]);
      int index;
      int count;
      expect_t item;
      index = start;
      count = 0;
      repeat (TemplateCount) begin
        int kind;
        int arg;
        int phy_kind;
        int phy_arg;
        kind = int'(template_word[index][15:12]);
        arg  = int'(template_word[index][11:0]);
        if (kind == KindEnd || kind > KindDout) break;
        case (kind)
          KindCmd: begin
            phy_kind = PhyKindCmd;
            phy_arg  = arg & 'hFF;
          end
          KindAddr: begin
            phy_kind = PhyKindAddr;
            phy_arg  = arg & 'hFF;
          end
          KindAddrCol: begin
            phy_kind = PhyKindAddr;
            phy_arg  = ((arg & 1) != 0) ? int'(req.column[15:8]) : int'(req.column[7:0]);
          end
          KindAddrRow: begin
            phy_kind = PhyKindAddr;
            case (arg & 3)
              0: phy_arg = int'(req.row[7:0]);
              1: phy_arg = int'(req.row[15:8]);
              2: phy_arg = int'(req.row[23:16]);
              default: phy_arg = 0;
            endcase
          end
          KindDin: begin
            phy_kind = PhyKindDin;
            phy_arg  = arg & 'hFF;
          end
          KindDinOffset: begin
            phy_kind = PhyKindDin;
            phy_arg  = offset_value;
          end
          KindWait: begin
            phy_kind = PhyKindWait;
            phy_arg  = arg;
          end
          KindWaitRb: begin
            phy_kind = PhyKindWaitRb;
            phy_arg  = 0;
          end
          KindTiming: begin
            phy_kind = PhyKindTiming;
            phy_arg  = arg;
          end
          default: begin
            phy_kind = PhyKindDout;
            phy_arg  = int'(req.ctx.page_beats);
          end
        endcase
        item.entry = {3'(phy_kind), 2'(target), 16'(phy_arg)};
        item.restore = restore;
        item.set_pending = set_pending;
        item.clear_pending = 0;
        item.request = request;
        list.push_back(item);
        count++;
        index = (index + 1) % TemplateCount;
      end
      return count;
    endfunction

    // Entries of one request, in order. A DIN_OFFSET gives the read's offset in
    // a level change, offset 0 of the restored level in a restore, and offset 0
    // of the job's level in a start or end template.
    function void expand(seq_req_t req, int request, ref expect_t list[$]);
      int level;
      int mode;
      int count;
      int offset_value;
      int restore_value;
      level = int'(req.level_entry);
      mode  = int'(req.mode);
      case (req.op)
        SeqOpStart: begin
          if (pending.valid) begin
            restore_value = offset_byte(pending.level, 0);
            count = walk(change_start(pending.level), pending.target, restore_value, req, 1, 0,
                         request, list);
            count += walk(
                end_start(pending.mode), pending.target, restore_value, req, 1, 0, request, list
            );
            if (count == 0) pending.valid = 0;
            else list[$].clear_pending = 1;
          end
          offset_value = offset_byte(level, 0);
          void'(walk(start_start(mode), int'(req.target), offset_value, req, 0, 0, request, list));
        end
        SeqOpRead: begin
          offset_value = offset_byte(level, int'(req.level));
          if (req.change_level) begin
            void'(walk(change_start(level), int'(req.target), offset_value, req, 0, 1, request,
                       list));
          end
          void'(walk(read_start(level), int'(req.target), offset_value, req, 0, 0, request, list));
        end
        SeqOpEnd: begin
          offset_value = offset_byte(level, 0);
          count =
              walk(change_start(level), int'(req.target), offset_value, req, 1, 0, request, list);
          count += walk(end_start(mode), int'(req.target), offset_value, req, 1, 0, request, list);
          if (count == 0) pending.valid = 0;
          else list[$].clear_pending = 1;
        end
        default: ;
      endcase
    endfunction

    // Effects of an accepted entry
    function void accepted(expect_t item, seq_req_t req);
      if (item.clear_pending) begin
        pending.valid = 0;
      end else if (item.set_pending) begin
        pending = '{
            valid: 1,
            target: int'(req.target),
            mode: int'(req.mode),
            level: int'(req.level_entry)
        };
      end
    endfunction
  endclass

endpackage
