// LDPC decoder constants and schedules

package mg_ldd_pkg;

  import mg_pkg::*;
  import mg_ldpc_tables_pkg::*;

  // Lanes and passes
  localparam int unsigned ZC_MAX = ZC_BG2;
  localparam int unsigned LANES = LDD_LANES;
  localparam int unsigned PASSES_BG2 = (ZC_BG2 + LANES - 1) / LANES;
  localparam int unsigned PASSES_BG1 = (ZC_BG1 + LANES - 1) / LANES;
  localparam int unsigned PASSES_MAX = PASSES_BG2;
  localparam int unsigned PASS_W = (PASSES_MAX > 1) ? $clog2(PASSES_MAX) : 1;
  localparam int unsigned SLOTS = PASSES_MAX * LANES;

  // Word widths
  localparam int unsigned P_W = 8;
  localparam int signed P_MAX = 127;
  localparam int unsigned MAG_W = 6;
  localparam int unsigned MAG_MAX = 63;
  localparam int unsigned R_W = 7;

  // SECDED words of eight values
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = ZC_MAX / GROUP;
  localparam int unsigned GROUPS_BG1 = ZC_BG1 / GROUP;
  localparam int unsigned POST_DATA_W = GROUP * P_W;
  localparam int unsigned POST_CODE_W = POST_DATA_W + mg_secded_pkg::check_width(POST_DATA_W);
  localparam int unsigned CW_DATA_W = GROUP * LLR_W;
  localparam int unsigned CW_CODE_W = CW_DATA_W + mg_secded_pkg::check_width(CW_DATA_W);
  localparam int unsigned CW_WORD_W = GROUPS * CW_CODE_W;

  // Code structure
  localparam int unsigned COLS = 30;
  localparam int unsigned COLS_BG2 = 22;
  localparam int unsigned COL_W = 5;
  localparam int unsigned CW_DEPTH = 32;
  localparam int unsigned CW_ADDR_W = COL_W + 1;
  // Name three wide macros for the codeword buffers, because the area rule
  // picks 26 narrow tiles, which are hard to place around the lanes
  localparam int CW_MACRO = mg_ram_pkg::FAKERAM7_64X256;
  localparam int unsigned LAYERS = BG2_ROWS;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned EDGES = BG1_CIRCULANTS;
  localparam int unsigned EDGES_WIDE = BG2_CIRCULANTS;
  localparam int unsigned EDGE_W = 7;
  localparam int unsigned DEG_W = 5;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned POS_W = 7;
  localparam int unsigned OUT_BITS = 22 * ZC_BG1;

  // Q FIFO between the check-node input and the write-back, in passes
  localparam int unsigned QFIFO_DEPTH = IS_SMALL ? 128 : 32;
  localparam int unsigned QFIFO_W = $clog2(QFIFO_DEPTH + 1);

  typedef logic signed [P_W-1:0] post_t;
  typedef logic [MAG_W-1:0] mag_t;

  // Check-row record of one layer: normalized minima, index of the first
  // minimum and the sign parity
  typedef struct packed {
    mag_t min1;
    mag_t min2;
    logic [DEG_W-1:0] idx;
    logic parity;
  } rec_t;

  // Accumulated check-row state before normalization
  typedef rec_t cnu_t;

  // One circulant in processing order
  typedef struct packed {
    logic [LAYER_W-1:0] row;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic [SHIFT_W-1:0] ishift;
    logic [EDGE_W-1:0]  edge_id;
    logic [DEG_W-1:0]   k;
    logic               first_in_row;
    logic               last_in_row;
    logic               first_occ;
  } item_t;

  // Item as it travels down the pipeline
  typedef struct packed {
    logic  copy;
    logic  iter1;
    logic  iter_last;
    logic  cw_read;
    logic  zero;
    item_t item;
  } desc_t;

  // Q FIFO entry header, one per pass
  typedef struct packed {
    logic [PASS_W-1:0]  pass;
    logic               last_pass;
    logic [LAYER_W-1:0] row;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] ishift;
    logic [DEG_W-1:0]   k;
    logic               first_in_row;
    logic               last_in_row;
    logic               iter_last;
  } entry_t;

  localparam rec_t CNU_INIT = '{
      min1: mag_t'(MAG_MAX),
      min2: mag_t'(MAG_MAX),
      idx: '0,
      parity: 1'b0
  };

  // Normalization by 0.75, rounded down. Rounding half up would leave the
  // small messages of the waterfall unscaled and costs about 0.1 dB.
  function automatic mag_t normalize(mag_t value);
    logic [MAG_W+1:0] scaled;
    scaled = {2'b00, value} + {1'b0, value, 1'b0};
    return mag_t'(scaled >> 2);
  endfunction

  // Check-to-variable message of edge k from a row record and the edge's Q sign
  function automatic logic signed [R_W-1:0] message(rec_t rec, logic [DEG_W-1:0] k, logic sign);
    logic [R_W-1:0] mag;
    mag = {1'b0, (k == rec.idx) ? rec.min2 : rec.min1};
    return (rec.parity ^ sign) ? -$signed(mag) : $signed(mag);
  endfunction

  // Posterior arithmetic saturates to +-127
  localparam logic signed [P_W:0] SAT_HIGH = (P_W + 1)'(P_MAX);
  localparam logic signed [P_W:0] SAT_LOW = -SAT_HIGH;

  function automatic post_t saturate(logic signed [P_W:0] value);
    if (value > SAT_HIGH) begin
      return post_t'(P_MAX);
    end else if (value < SAT_LOW) begin
      return post_t'(-P_MAX);
    end
    return post_t'(value);
  endfunction

  // Padded to powers of two, so no index can pass the end
  typedef item_t [2**POS_W-1:0] sched_t;
  typedef logic [2**LAYER_W-1:0][POS_W-1:0] row_start_t;

  // Per-block constants, indexed by code rate and size class
  typedef struct packed {
    logic             bg1;
    logic [6:0]       zc;
    logic [E_W-1:0]   e_len;
    logic [COL_W-1:0] kb;
    logic [COL_W-1:0] fill_last_col;
    logic [6:0]       fill_last_off;
    logic [COL_W-1:0] odd_col;
    logic [6:0]       odd_off;
    logic [LAYER_W:0] layers;
    logic [COL_W-1:0] info_cols;
    logic [COL_W-1:0] fill_col;
    logic [6:0]       fill_off;
  } blk_cfg_t;

  // The table builders below run at elaboration only. Their loop variables
  // are wider than the table fields they index.
  // verilator lint_off UNUSEDSIGNAL

  function automatic int unsigned kprime_of(int unsigned size);
    return (size == 0) ? 512 : (size == 1) ? 768 : 1024;
  endfunction

  function automatic int unsigned e_of(int unsigned rate, int unsigned size);
    int unsigned kprime;
    kprime = kprime_of(size);
    case (rate)
      1: return 2 * kprime;
      2: return 3 * kprime / 2;
      3: return 5 * kprime / 4;
      default: return kprime;
    endcase
  endfunction

  function automatic mg_circulant_t circulant(bit bg1, int unsigned index);
    return bg1 ? BG1_TABLE[index] : BG2_TABLE[index];
  endfunction

  function automatic int unsigned row_start(bit bg1, int unsigned row);
    return bg1 ? BG1_ROW_START[row] : BG2_ROW_START[row];
  endfunction

  function automatic int unsigned rows_of(bit bg1);
    return bg1 ? BG1_ROWS : BG2_ROWS;
  endfunction

  function automatic int unsigned zc_of(bit bg1);
    return bg1 ? ZC_BG1 : ZC_BG2;
  endfunction

  function automatic int unsigned kb_of(bit bg1);
    return bg1 ? K_BG1 / ZC_BG1 : K_BG2 / ZC_BG2;
  endfunction

  // Columns that hold only filler bits are never read
  function automatic bit filler_column(bit bg1, int unsigned size, int unsigned col);
    int unsigned zc;
    zc = zc_of(bg1);
    return col * zc >= kprime_of(size) && (col + 1) * zc <= kb_of(bg1) * zc;
  endfunction

  function automatic bit row_has(bit bg1, int unsigned row, int unsigned col);
    for (int unsigned index = row_start(bg1, row); index < row_start(bg1, row + 1); index++) begin
      if (circulant(bg1, index).col == 7'(col)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Order inside a row: columns the next row reads go first, columns the
  // previous row wrote go last, so fewer reads wait on a write-back
  function automatic int order_key(bit bg1, int unsigned row, int unsigned col);
    int unsigned rows;
    int unsigned prev;
    int unsigned next;
    rows = rows_of(bg1);
    prev = (row == 0) ? rows - 1 : row - 1;
    next = (row + 1 == rows) ? 0 : row + 1;
    return 2 * int'(row_has(bg1, prev, col)) - int'(row_has(bg1, next, col));
  endfunction

  function automatic sched_t build_schedule(bit bg1, int unsigned size);
    sched_t sched;
    int unsigned pos;
    int unsigned k;
    int unsigned zc;
    mg_circulant_t entry;
    bit seen;
    sched = '0;
    pos = 0;
    zc = zc_of(bg1);
    for (int unsigned row = 0; row < rows_of(bg1); row++) begin
      k = 0;
      for (int key = -1; key <= 2; key++) begin
        for (
            int unsigned index = row_start(bg1, row); index < row_start(bg1, row + 1); index++
        ) begin
          entry = circulant(bg1, index);
          if (!filler_column(
                  bg1, size, int'(entry.col)
              ) && order_key(
                  bg1, row, int'(entry.col)
              ) == key) begin
            seen = 1'b0;
            for (int unsigned earlier = 0; earlier < row; earlier++) begin
              seen |= row_has(bg1, earlier, int'(entry.col));
            end
            sched[pos].row = LAYER_W'(row);
            sched[pos].col = COL_W'(entry.col);
            sched[pos].shift = entry.shift;
            sched[pos].ishift = (entry.shift == 0) ? '0 : SHIFT_W'(zc - entry.shift);
            sched[pos].edge_id = EDGE_W'(index);
            sched[pos].k = DEG_W'(k);
            sched[pos].first_in_row = (k == 0);
            sched[pos].last_in_row = 1'b0;
            sched[pos].first_occ = !seen;
            k++;
            pos++;
          end
        end
      end
      sched[pos-1].last_in_row = 1'b1;
    end
    return sched;
  endfunction

  // Position of the first circulant of each row in a schedule
  function automatic row_start_t build_row_start(bit bg1, int unsigned size);
    row_start_t  starts;
    int unsigned pos;
    starts = '0;
    pos = 0;
    for (int unsigned row = 0; row < LAYERS; row++) begin
      starts[row] = POS_W'(pos);
      if (row < rows_of(bg1)) begin
        for (
            int unsigned index = row_start(bg1, row); index < row_start(bg1, row + 1); index++
        ) begin
          if (!filler_column(bg1, size, int'(circulant(bg1, index).col))) begin
            pos++;
          end
        end
      end
    end
    for (int unsigned row = LAYERS; row < 2 ** LAYER_W; row++) begin
      starts[row] = POS_W'(pos);
    end
    return starts;
  endfunction

  // Lifted position of the e-th rate-matched bit
  function automatic int unsigned position_of(int unsigned rate, int unsigned size, int unsigned e);
    bit bg1;
    int unsigned zc;
    int unsigned kprime;
    int unsigned k;
    bg1 = (rate == 3);
    zc = zc_of(bg1);
    kprime = kprime_of(size);
    k = kb_of(bg1) * zc;
    return (e < kprime - 2 * zc) ? e + 2 * zc : e + 2 * zc + k - kprime;
  endfunction

  function automatic blk_cfg_t build_blk_cfg(int unsigned rate, int unsigned size);
    blk_cfg_t cfg;
    bit bg1;
    int unsigned zc;
    int unsigned kprime;
    int unsigned e_len;
    int unsigned last;
    int unsigned odd;
    cfg = '0;
    kprime = kprime_of(size);
    e_len = e_of(rate, size);
    bg1 = (rate == 3);
    zc = (rate == 0) ? ZC_BG2 : zc_of(bg1);
    cfg.bg1 = bg1;
    cfg.zc = 7'(zc);
    cfg.e_len = E_W'(e_len);
    cfg.info_cols = COL_W'((kprime + zc - 1) / zc);
    cfg.fill_col = COL_W'(kprime / zc);
    cfg.fill_off = 7'(kprime % zc);
    if (rate != 0) begin
      last = position_of(rate, size, e_len - 1);
      odd = position_of(rate, size, e_len / 2);
      cfg.kb = COL_W'(kb_of(bg1));
      cfg.fill_last_col = COL_W'((kprime - 1) / zc);
      cfg.fill_last_off = 7'((kprime - 1) % zc);
      cfg.odd_col = COL_W'(odd / zc);
      cfg.odd_off = 7'(odd % zc);
      cfg.layers = (LAYER_W + 1)'((last / zc < kb_of(bg1) + 3) ? 4 : last / zc - kb_of(bg1) + 1);
    end
    return cfg;
  endfunction

  localparam sched_t SCHED_BG2[3] = '{
      build_schedule(1'b0, 0),
      build_schedule(1'b0, 1),
      build_schedule(1'b0, 2)
  };
  localparam sched_t SCHED_BG1[3] = '{
      build_schedule(1'b1, 0),
      build_schedule(1'b1, 1),
      build_schedule(1'b1, 2)
  };
  localparam row_start_t ROWS_BG2[3] = '{
      build_row_start(1'b0, 0),
      build_row_start(1'b0, 1),
      build_row_start(1'b0, 2)
  };
  localparam row_start_t ROWS_BG1[3] = '{
      build_row_start(1'b1, 0),
      build_row_start(1'b1, 1),
      build_row_start(1'b1, 2)
  };
  // verilator lint_on UNUSEDSIGNAL

  // Indexed by {rate, size}. The reserved size repeats K' = 1024.
  localparam blk_cfg_t BLK_CFG[16] = '{
      build_blk_cfg(0, 0),
      build_blk_cfg(0, 1),
      build_blk_cfg(0, 2),
      build_blk_cfg(0, 2),
      build_blk_cfg(1, 0),
      build_blk_cfg(1, 1),
      build_blk_cfg(1, 2),
      build_blk_cfg(1, 2),
      build_blk_cfg(2, 0),
      build_blk_cfg(2, 1),
      build_blk_cfg(2, 2),
      build_blk_cfg(2, 2),
      build_blk_cfg(3, 0),
      build_blk_cfg(3, 1),
      build_blk_cfg(3, 2),
      build_blk_cfg(3, 2)
  };

endpackage
