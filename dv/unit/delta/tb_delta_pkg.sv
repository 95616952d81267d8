// =============================================================================
// tb_delta_pkg.sv
// Page model and binning reference for the delta engine testbench
// =============================================================================

package tb_delta_pkg;

  import ryg_pkg::*;

  localparam int Cells = 64;
  localparam int WindowCells = WindowBeats * Cells;

  // ---------------------------------------------------------------------------
  // Cell behaviour of a page
  // ---------------------------------------------------------------------------
  typedef enum int {
    ProfileErased,
    ProfileThreshold,
    ProfileLastLevel,
    ProfileRuns,
    ProfileRepeatCase
  } profile_e;

  typedef struct {
    int bin;
    int add_a;
    int add_b;
  } update_t;

  // Small deterministic hash, so both sweep orders see the same noise
  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c,
                                      int unsigned d);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ b * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D ^ d * 32'h27D4_EB2F;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    return h ^ (h >> 15);
  endfunction

  class page_c;
    // Setup
    int                     index;
    longint unsigned        addr;
    int                     beats;
    int                     levels;
    int                     repeats;
    order_e                 order;
    int                     offsets        [];
    bit                     polarity;
    bit                     classify;
    bit                     window;
    bit                     records;
    int                     window_start;
    profile_e               profile;
    int                     seed;
    int                     noise_permille;
    int                     threshold      [];
    bit              [15:0] level_mask     [];
    bit              [ 1:0] cls            [];
    bit              [63:0] cond           []   [];

    // Expected results
    read_counts_t           counts         [];
    update_t                updates        []   [$ ];
    bit              [ 9:0] window_rec     [];
    int                     population     [3 ];

    function new(int index, int beats, int levels, int repeats, order_e order, int first_offset,
                 int step);
      this.index   = index;
      this.beats   = beats;
      this.levels  = levels;
      this.repeats = repeats;
      this.order   = order;
      offsets      = new[levels];
      for (int i = 0; i < levels; i++) begin
        offsets[i] = (order == OrderDescending) ? first_offset - i * step : first_offset + i * step;
      end
      threshold  = new[beats * Cells];
      level_mask = new[beats * Cells];
      cls        = new[beats * Cells];
    endfunction

    function int reads();
      return levels * repeats;
    endfunction

    // Whether a cell_id conducts at a visited offset and repeat
    function bit conducts(int cell_id, int level_index, int repeat_index);
      bit value;
      int offset;
      offset = offsets[level_index];
      case (profile)
        ProfileErased:     value = 1'b1;
        ProfileThreshold:  value = (offset >= threshold[cell_id]);
        ProfileLastLevel:  value = (level_index == levels - 1);
        ProfileRuns:       value = level_mask[cell_id][level_index];
        ProfileRepeatCase: value = (offset == 11) || ((offset == 10) && (repeat_index == 1));
        default:           value = 1'b0;
      endcase
      if ((noise_permille != 0) && ((mix(
              seed, cell_id, offset + 1000, repeat_index
          ) % 1000) < noise_permille)) begin
        value = !value;
      end
      return value;
    endfunction

    function void build();
      cond = new[reads()];
      for (int n = 0; n < reads(); n++) begin
        cond[n] = new[beats];
        for (int b = 0; b < beats; b++) begin
          for (int k = 0; k < Cells; k++) begin
            cond[n][b][k] = conducts(b * Cells + k, n / repeats, n % repeats);
          end
        end
      end
    endfunction

    function bit [63:0] beat_data(int n, int b);
      return polarity ? ~cond[n][b] : cond[n][b];
    endfunction

    function bit [ClassWordBits-1:0] class_word(int pair);
      bit [ClassWordBits-1:0] word;
      word = '0;
      for (int j = 0; j < PairCells; j++) begin
        int cell_id = pair * PairCells + j;
        if (cell_id < beats * Cells) begin
          word[2*j+:2] = cls[cell_id];
        end
      end
      return word;
    endfunction

    function read_ctx_t ctx(int n);
      read_ctx_t c;
      c                = '0;
      c.page_addr      = AxiAddrBits'(addr);
      c.page_index     = PageCountBits'(index);
      c.read_index     = ReadIndexBits'(n);
      c.level          = LevelBits'(offsets[n/repeats]);
      c.repeat_index   = RepeatIndexBits'(n % repeats);
      c.order          = order;
      c.polarity       = polarity;
      c.first_of_page  = (n == 0);
      c.first_of_level = (n % repeats == 0);
      c.last_of_level  = (n % repeats == repeats - 1);
      c.last_of_page   = (n == reads() - 1);
      c.classify       = classify;
      c.window         = window;
      c.records        = records;
      c.bisect         = (order == OrderBisecting);
      c.window_start   = BeatIndexBits'(window_start);
      c.page_beats     = BeatIndexBits'(beats);
      return c;
    endfunction

    // -------------------------------------------------------------------------
    // Reference: binning and counts of interface section 7
    // -------------------------------------------------------------------------
    function void compute();
      int n_reads;
      int conducting[];
      int flips[];
      int toggles[];
      int binned[][3];
      int last[][3];
      int above[][3];
      bit bisect;

      n_reads    = reads();
      bisect     = (order == OrderBisecting);
      conducting = new[n_reads];
      flips      = new[n_reads];
      toggles    = new[n_reads];
      binned     = new[n_reads];
      last       = new[n_reads];
      above      = new[n_reads];
      for (int n = 0; n < n_reads; n++) begin
        conducting[n] = 0;
        flips[n]      = 0;
        toggles[n]    = 0;
        for (int x = 0; x < 3; x++) begin
          binned[n][x] = 0;
          last[n][x]   = 0;
          above[n][x]  = 0;
        end
      end
      population = '{0, 0, 0};
      window_rec = new[window ? WindowCells : 0];

      for (int cell_id = 0; cell_id < beats * Cells; cell_id++) begin
        int b;
        int k;
        int cx;
        bit level_on[];
        bit any;
        bit flipped;
        int lowest;
        int first_read;
        int run_start;
        int run_end;

        b          = cell_id / Cells;
        k          = cell_id % Cells;
        cx         = classify ? ((cls[cell_id] >= 2) ? 2 : int'(cls[cell_id])) : 0;
        level_on   = new[levels];
        any        = 0;
        flipped    = 0;
        lowest     = 1000;
        first_read = -1;
        population[cx]++;

        for (int n = 0; n < n_reads; n++) begin
          bit now;
          now = cond[n][b][k];
          if (now) begin
            conducting[n]++;
            level_on[n/repeats] = 1;
            any = 1;
            if (offsets[n/repeats] < lowest) lowest = offsets[n/repeats];
            if (first_read < 0) first_read = n;
          end
          if ((n % repeats != 0) && (now != cond[n-1][b][k])) begin
            toggles[n]++;
            flipped = 1;
          end
          if (!bisect && (n % repeats == 0) && (n > 0)) begin
            bit previous;
            previous = cond[n-1][b][k];
            if ((order == OrderDescending) ? (!previous && now) : (previous && !now)) begin
              flips[n]++;
              flipped = 1;
            end
          end
        end

        if (!bisect) begin
          if (!any) begin
            above[n_reads-1][cx]++;
          end else if (order == OrderAscending) begin
            binned[first_read][cx]++;
          end else begin
            run_start = -1;
            run_end   = -1;
            for (int i = 0; i < levels; i++) begin
              if (run_start < 0) begin
                if (level_on[i]) run_start = i;
              end else if ((run_end < 0) && !level_on[i]) begin
                run_end = i;
              end
            end
            if (run_end >= 0) begin
              binned[run_end*repeats+repeats-1][cx]++;
            end else begin
              last[n_reads-1][cx]++;
            end
          end
        end

        if (window && (b >= window_start) && (b < window_start + WindowBeats)) begin
          window_rec[(b-window_start)*Cells+k] = {flipped, any, any ? 8'(lowest) : 8'h00};
        end
      end

      counts  = new[n_reads];
      updates = new[n_reads];
      for (int n = 0; n < n_reads; n++) begin
        read_counts_t c;
        c.conducting   = CellCountBits'(conducting[n]);
        c.flip_backs   = CellCountBits'(flips[n]);
        c.toggles      = CellCountBits'(toggles[n]);
        c.binned_a     = CellCountBits'(binned[n][0]);
        c.binned_b     = CellCountBits'(binned[n][1]);
        c.binned_other = CellCountBits'(binned[n][2]);
        c.last_a       = CellCountBits'(last[n][0]);
        c.last_b       = CellCountBits'(last[n][1]);
        c.last_other   = CellCountBits'(last[n][2]);
        c.above_a      = CellCountBits'(above[n][0]);
        c.above_b      = CellCountBits'(above[n][1]);
        c.above_other  = CellCountBits'(above[n][2]);
        counts[n]      = c;

        // Histogram updates of the read, zero ones left out
        if (!bisect) begin
          int bin_offset;
          bin_offset = (order == OrderDescending && n >= repeats) ? offsets[n/repeats-1] :
              offsets[n/repeats];
          if (binned[n][0] + binned[n][1] != 0) begin
            updates[n].push_back('{bin_offset + 128, binned[n][0], binned[n][1]});
          end
          if (last[n][0] + last[n][1] != 0) begin
            updates[n].push_back('{offsets[levels-1] + 128, last[n][0], last[n][1]});
          end
          if (above[n][0] + above[n][1] != 0) begin
            updates[n].push_back('{AboveBin, above[n][0], above[n][1]});
          end
        end
      end
    endfunction

  endclass

endpackage
