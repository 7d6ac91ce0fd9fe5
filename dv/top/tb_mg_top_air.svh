// Blocks and words on air

localparam int unsigned AIR_LEADIN = 0;
localparam int unsigned AIR_IDLE = 1;
localparam int unsigned AIR_CONTROL = 2;
localparam int unsigned AIR_START = 3;
localparam int unsigned AIR_CONT = 4;

// Symbols in one idle block
localparam int unsigned AIR_IDLE_BPSK = 608;
localparam int unsigned AIR_IDLE_QPSK = 304;

// One block as it went on air, with what mg_cs handed over for it
class air_block;
  int unsigned kind;
  logic [31:0] words[$];
  logic [14:0][31:0] slots = '0;
  int frame_session = -1;
  int frame_seq = -1;
  int frame_len = -1;
  bit frame_exp;
  int unsigned frame_block;
  int unsigned code_rate;
  int unsigned size;
  int unsigned rate_div;
  longint unsigned start;
  longint unsigned done;

  // A block from a buffer that the transmitter replaced by an idle block
  air_block lost;

  function string text();
    case (kind)
      AIR_LEADIN: return "L";
      AIR_IDLE: return lost == null ? "I" : {"I<", lost.text(), ">"};
      AIR_CONTROL: begin
        string out = "C[";
        foreach (words[i]) out = {out, i == 0 ? "" : " ", $sformatf("%08h", words[i])};
        return {out, "]"};
      end
      AIR_START: return $sformatf("%s%0d.%0d(%0d)", frame_exp ? "E" : "S", frame_session, frame_seq, frame_len);
      default: return $sformatf("F%0d.%0d", frame_session, frame_seq);
    endcase
  endfunction

  function bit has_word(logic [31:0] word);
    foreach (words[i]) if (words[i] == word) return 1'b1;
    return 1'b0;
  endfunction

  // The block that mg_cs handed over, whether or not it reached the air
  function air_block taken();
    return lost == null ? this : lost;
  endfunction

  function bit is_frame();
    return kind inside {AIR_START, AIR_CONT};
  endfunction
endclass

// One burst, from tx_on_o rising to its fall
class air_burst;
  int unsigned index;
  longint unsigned on;
  longint unsigned off;
  air_block blocks[$];

  // Closed by a reset rather than by tx_on_o
  bit cut;

  // Repeats of a kind without words are counted, not listed
  function string text(int unsigned max_groups = 60, int unsigned first = 0);
    string out = first == 0 ? "" : $sformatf("(%0d blocks) ...", first);
    int unsigned groups = 0;
    int unsigned i = first;
    while (i < blocks.size()) begin
      string item = blocks[i].text();
      int unsigned run = 1;
      while (i + run < blocks.size() && blocks[i + run].text() == item) run++;
      if (groups == max_groups) begin
        out = {out, $sformatf(" ... %0d blocks more", blocks.size() - i)};
        break;
      end
      out = {out, out.len() == 0 ? "" : " ", item, run > 1 ? $sformatf("x%0d", run) : ""};
      groups++;
      i += run;
    end
    return out;
  endfunction

  // First block and word that carry a turn word, or -1
  function void find_turn(output int block_index, output int slot_index);
    block_index = -1;
    slot_index = -1;
    foreach (blocks[b]) begin
      air_block block = blocks[b].taken();
      if (block.kind != AIR_CONTROL) continue;
      for (int s = 0; s < 15; s++) begin
        if (block.slots[s][31:28] == mg_pkg::CW_TURN) begin
          block_index = b;
          slot_index = s;
          return;
        end
      end
    end
  endfunction
endclass

// ---------------------------------------------------------------------------
// Nets that the monitor follows in each modem
// ---------------------------------------------------------------------------

logic air_beat_now[2];
mg_pkg::mg_tx_beat_t air_beat_value[2];
mg_pkg::mg_tx_evt_t air_event[2];
logic air_leadin_now[2];
mg_pkg::mg_session_info_t air_session_now[2];
int unsigned air_rate_div_now[2];
logic air_drop_now[2];

always_comb begin
  air_beat_now[0] = g_modem[0].u_modem.txb_valid && g_modem[0].u_modem.txb_ready;
  air_beat_now[1] = g_modem[1].u_modem.txb_valid && g_modem[1].u_modem.txb_ready;
  air_beat_value[0] = g_modem[0].u_modem.txb;
  air_beat_value[1] = g_modem[1].u_modem.txb;
  air_event[0] = g_modem[0].u_modem.tx_evt;
  air_event[1] = g_modem[1].u_modem.tx_evt;
  air_leadin_now[0] = g_modem[0].u_modem.tx_leadin;
  air_leadin_now[1] = g_modem[1].u_modem.tx_leadin;
  air_session_now[0] = g_modem[0].u_modem.session;
  air_session_now[1] = g_modem[1].u_modem.session;
  air_rate_div_now[0] = g_modem[0].u_modem.tx_phy.rate_div;
  air_rate_div_now[1] = g_modem[1].u_modem.tx_phy.rate_div;
  air_drop_now[0] = g_modem[0].u_modem.tx_drop;
  air_drop_now[1] = g_modem[1].u_modem.tx_drop;
end

// ---------------------------------------------------------------------------
// Monitor state
// ---------------------------------------------------------------------------

air_block air_taken[2][$];
air_block air_building[2];
air_block air_started[2];
air_burst air_now[2];
air_burst air_bursts[2][$];
int unsigned air_beat_index[2];
int air_frame_session[2] = '{-1, -1};
int air_frame_seq[2] = '{-1, -1};
int air_frame_len[2] = '{-1, -1};
bit air_frame_exp[2];
int unsigned air_frame_block[2];
longint unsigned air_boundary[2];
int unsigned air_leadin_clocks[2];
int unsigned air_block_clocks[2];

// One line per burst, and with air_print_blocks one line per block
bit air_print = 1'b1;
bit air_print_blocks = 1'b0;

// Session ends of each modem: clock, cause and session number
longint unsigned end_at[2][$];
int unsigned end_cause_at[2][$];
int unsigned end_session_at[2][$];

// Turn words as mg_mac queues them, by clock
longint unsigned air_turn_queued[2][$];

// Bursts counted while a test sets air_count_session
bit air_count_session = 1'b0;
int unsigned air_session_bursts[2] = '{0, 0};
int unsigned air_session_turns[2] = '{0, 0};
int unsigned air_session_frame_blocks[2] = '{0, 0};

// Bursts checked against the rule after the turn word
int unsigned air_turn_bursts[2] = '{0, 0};
int unsigned air_turn_faults[2] = '{0, 0};

// Overlap at each pass of the turn, in symbols of the holder
real air_overlaps[$];
air_burst air_pass_waiting[2];
int air_pass_turn[2];

// ---------------------------------------------------------------------------
// Rule of Bursts and turns after the turn word
// ---------------------------------------------------------------------------

function automatic bit air_session_ended_in(int unsigned m, air_burst burst);
  foreach (end_at[m][i]) if (end_at[m][i] >= burst.on && end_at[m][i] <= burst.off) return 1'b1;
  return 1'b0;
endfunction

// The holder sends exactly two blocks after the block with the turn word and
// stops, with no frame block and no word among them. When its session ends
// in the burst, the teardown word of that session may follow, and the burst
// ends with the block that carries it, or within two blocks without one.
function automatic void air_check_turn(int unsigned m, air_burst burst, int turn_block, int turn_slot);
  logic [31:0] turn = burst.blocks[turn_block].taken().slots[turn_slot];
  bit ended = air_session_ended_in(m, burst);
  int unsigned after = burst.blocks.size() - 1 - turn_block;
  int teardown_block = -1;
  string faults[$];

  // Frame blocks and words behind the turn word
  for (int b = turn_block; b < burst.blocks.size(); b++) begin
    air_block block = burst.blocks[b].taken();
    if (b > turn_block && block.is_frame()) begin
      faults.push_back($sformatf("frame block %s %0d blocks after the turn word", block.text(), b - turn_block));
    end
    if (block.kind != AIR_CONTROL) continue;
    for (int s = b == turn_block ? turn_slot + 1 : 0; s < 15; s++) begin
      logic [31:0] word = block.slots[s];
      if (word == 0) continue;
      if (ended && word[31:28] == mg_pkg::CW_TEARDOWN && word[27:24] == turn[27:24]) begin
        teardown_block = b;
      end else begin
        faults.push_back($sformatf("word %08h %0d blocks after the turn word", word, b - turn_block));
      end
    end
  end

  // Blocks after the turn word
  if (!ended && after != 2) begin
    faults.push_back($sformatf("%0d blocks after the block with the turn word, expected 2", after));
  end else if (ended && teardown_block >= 0 && teardown_block != burst.blocks.size() - 1) begin
    faults.push_back($sformatf("%0d blocks after the block with the teardown word, expected none",
                               burst.blocks.size() - 1 - teardown_block));
  end else if (ended && teardown_block < 0 && after > 2) begin
    faults.push_back($sformatf("%0d blocks after the block with the turn word and a session end, expected 2 at most",
                               after));
  end

  air_turn_bursts[m]++;
  if (faults.size() != 0) begin
    string all = "";
    foreach (faults[i]) all = {all, i == 0 ? "" : ", ", faults[i]};
    air_turn_faults[m]++;
    fail($sformatf("%s burst %0d at %0.1f us, turn word %08h in block %0d: %s; burst is %s", modem_name[m],
                   burst.index, to_us(burst.on), turn, turn_block + 1, all,
                   burst.text(60, turn_block > 4 ? turn_block - 4 : 0)));
  end
endfunction

// ---------------------------------------------------------------------------
// Overlap at a pass of the turn, from the taker's tx_on_o rising to the
// holder's falling
// ---------------------------------------------------------------------------

function automatic void air_note_pass(int unsigned holder, air_burst burst, int turn_block,
                                      longint unsigned taken_at);
  real clocks = real'(burst.off) - real'(taken_at);
  real clocks_per_symbol = real'(CLK_HZ) * real'(burst.blocks[turn_block].rate_div) / real'(SYM_RATE_MAX_HZ);
  real symbols = clocks / clocks_per_symbol;
  air_overlaps.push_back(symbols);
  note($sformatf("turn passed from %s to %s: %0.0f symbols of overlap (%0.0f clocks)", modem_name[holder],
                 modem_name[1-holder], symbols, clocks));
endfunction

function automatic void air_report_overlap();
  real largest = 0.0;
  real smallest = 0.0;
  foreach (air_overlaps[i]) begin
    if (i == 0 || air_overlaps[i] > largest) largest = air_overlaps[i];
    if (i == 0 || air_overlaps[i] < smallest) smallest = air_overlaps[i];
  end
  if (air_overlaps.size() == 0) begin
    progress("overlap at the turn: no pass of the turn");
  end else begin
    progress($sformatf("overlap at the turn: %0d passes, largest %0.0f symbols, smallest %0.0f symbols",
                       air_overlaps.size(), largest, smallest));
  end
endfunction

// ---------------------------------------------------------------------------
// Opening and closing bursts
// ---------------------------------------------------------------------------

function automatic void air_print_each_block(int unsigned m, air_burst burst);
  string out = $sformatf("%s burst %0d on air from %0d to %0d, %0d blocks:", modem_name[m], burst.index, burst.on,
                         burst.off, burst.blocks.size());
  foreach (burst.blocks[i]) begin
    out = {out, $sformatf("\n    %0d to %0d  %s", burst.blocks[i].start, burst.blocks[i].done,
                          burst.blocks[i].text())};
  end
  note(out);
endfunction

function automatic void air_close(int unsigned m);
  air_burst burst = air_now[m];
  int turn_block, turn_slot;
  burst.off = cycle;
  air_bursts[m].push_back(burst);
  air_now[m] = null;
  if (air_print) begin
    progress($sformatf("%s burst %0d on air %0.1f to %0.1f us: %s", modem_name[m], burst.index, to_us(burst.on),
                       to_us(burst.off), burst.text()));
  end
  if (air_print_blocks) air_print_each_block(m, burst);
  if (burst.cut) return;

  // Check the blocks after the turn word
  burst.find_turn(turn_block, turn_slot);
  if (turn_block >= 0) air_check_turn(m, burst, turn_block, turn_slot);

  // Count the bursts of a session
  if (air_count_session) begin
    air_session_bursts[m]++;
    if (turn_block >= 0) air_session_turns[m]++;
    foreach (burst.blocks[b]) if (burst.blocks[b].is_frame()) air_session_frame_blocks[m]++;
  end

  // Measure the pass now if the peer already took the turn, else when it does
  air_pass_waiting[m] = null;
  if (turn_block >= 0) begin
    int unsigned peer = 1 - m;
    if (air_now[peer] != null && air_now[peer].on >= burst.blocks[turn_block].start) begin
      air_note_pass(m, burst, turn_block, air_now[peer].on);
    end else if (air_now[peer] == null) begin
      air_pass_waiting[m] = burst;
      air_pass_turn[m] = turn_block;
    end
  end
endfunction

function automatic void air_open(int unsigned m);
  air_now[m] = new();
  air_now[m].index = air_bursts[m].size() + 1;
  air_now[m].on = cycle;
  air_boundary[m] = cycle;
  air_leadin_clocks[m] = 0;
  air_block_clocks[m] = 0;

  // A taker that starts after the holder stopped has a gap, a negative overlap
  if (air_pass_waiting[1-m] != null) begin
    air_note_pass(1 - m, air_pass_waiting[1-m], air_pass_turn[1-m], cycle);
    air_pass_waiting[1-m] = null;
  end
  air_pass_waiting[m] = null;
endfunction

// ---------------------------------------------------------------------------
// Monitor from the block port of mg_tx, its block events and tx_on_o
// ---------------------------------------------------------------------------

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    automatic bit on = port_vif[m].tx_on === 1'b1;
    if (rst_n[m] !== 1'b1 || !started) begin
      air_taken[m].delete();
      air_building[m] = null;
      air_started[m] = null;
      air_pass_waiting[m] = null;
      if (air_now[m] != null) begin
        air_now[m].cut = 1'b1;
        air_close(m);
      end
      continue;
    end

    // Record the session ends and the turn words queued
    if (session_end_now[m] === 1'b1) begin
      end_at[m].push_back(cycle);
      end_cause_at[m].push_back(end_cause_now[m]);
      end_session_at[m].push_back(air_session_now[m].session);
    end
    if (mac_word_now[m] === 1'b1 && mac_word_value[m][31:28] == mg_pkg::CW_TURN) air_turn_queued[m].push_back(cycle);

    // Collect the beats of each block that mg_tx takes
    if (air_beat_now[m] === 1'b1) begin
      automatic mg_pkg::mg_tx_beat_t beat = air_beat_value[m];
      if (air_building[m] == null) begin
        air_building[m] = new();
        air_beat_index[m] = 0;
        case (beat.hdr.btype)
          mg_pkg::BLK_CONTROL: air_building[m].kind = AIR_CONTROL;
          mg_pkg::BLK_FRAME_START: air_building[m].kind = AIR_START;
          mg_pkg::BLK_FRAME_CONT: air_building[m].kind = AIR_CONT;
          default: air_building[m].kind = AIR_IDLE;
        endcase
        air_building[m].code_rate = beat.hdr.rate;
        air_building[m].size = beat.hdr.size;
      end
      if (air_building[m].kind == AIR_CONTROL) begin
        for (int half = 0; half < 2; half++) begin
          automatic int unsigned slot = 2 * air_beat_index[m] + half;
          automatic logic [31:0] word = beat.data[32*half+:32];
          if (slot < 15) begin
            air_building[m].slots[slot] = word;
            if (word != 0) air_building[m].words.push_back(word);
          end
        end
      end
      if (air_building[m].kind == AIR_START && air_beat_index[m] == 0) begin
        air_frame_session[m] = beat.data[3:0];
        air_frame_exp[m] = beat.data[4];
        air_frame_seq[m] = beat.data[15:8];
        air_frame_len[m] = beat.data[26:16];
        air_frame_block[m] = 0;
      end else if (air_building[m].kind == AIR_CONT && air_beat_index[m] == 0) begin
        air_frame_block[m]++;
      end
      air_beat_index[m]++;
      if (beat.last) begin
        if (air_building[m].is_frame()) begin
          air_building[m].frame_session = air_frame_session[m];
          air_building[m].frame_exp = air_frame_exp[m];
          air_building[m].frame_seq = air_frame_seq[m];
          air_building[m].frame_len = air_frame_len[m];
          air_building[m].frame_block = air_frame_block[m];
        end
        air_taken[m].push_back(air_building[m]);
        air_building[m] = null;
      end
    end

    // Forget the blocks that mg_tx frees unsent while it is off and drop_i is
    // high, or every later block would be matched to an older one
    if (air_drop_now[m] === 1'b1 && !on && air_now[m] == null && air_taken[m].size() != 0) begin
      note($sformatf("%s: %0d blocks taken by mg_tx are dropped unsent", modem_name[m], air_taken[m].size()));
      air_taken[m].delete();
    end

    if (on && air_now[m] == null) air_open(m);

    // A block is lead-in when leadin_o is high for most of it
    air_block_clocks[m]++;
    if (air_leadin_now[m] === 1'b1) air_leadin_clocks[m]++;

    // Every boundary ends a block: an idle one of the transmitter's own, a
    // block from a buffer replaced by one, or the block from a buffer that
    // started on air before it
    if (air_event[m].blk_done === 1'b1) begin
      automatic air_block block;
      if (air_started[m] == null) begin
        block = new();
        block.kind = 2 * air_leadin_clocks[m] > air_block_clocks[m] ? AIR_LEADIN : AIR_IDLE;
      end else if (air_event[m].idle_sent === 1'b1) begin
        block = new();
        block.kind = AIR_IDLE;
        block.lost = air_started[m];
        note($sformatf("%s: a block from a buffer went out as an idle block", modem_name[m]));
      end else begin
        block = air_started[m];
      end
      air_started[m] = null;
      if (air_now[m] == null) begin
        fail($sformatf("%s: a block ended on air with tx_on_o low", modem_name[m]));
        air_open(m);
      end
      block.start = air_boundary[m];
      block.done = cycle;
      block.rate_div = air_rate_div_now[m];
      air_now[m].blocks.push_back(block);
      air_boundary[m] = cycle;
      air_leadin_clocks[m] = 0;
      air_block_clocks[m] = 0;
    end
    if (air_event[m].blk_start === 1'b1) begin
      if (air_taken[m].size() == 0) begin
        fail($sformatf("%s: a block from a buffer started on air that mg_tx never took", modem_name[m]));
      end else begin
        air_started[m] = air_taken[m].pop_front();
      end
    end

    if (!on && air_now[m] != null) air_close(m);
  end
end

// ---------------------------------------------------------------------------
// Dropouts aimed at SEQ frames on air
// ---------------------------------------------------------------------------

// Symbols from a block event to the pulse peak of its symbol on dac_o
localparam int unsigned AIR_SHAPER_SYMBOLS = 4;

int unsigned air_aim_round = 0;
air_block air_aim_target[2];
logic [31:0] air_aim_go_backs[2];

// Wait for the start block of a SEQ frame from sender m to begin on air, then
// silence the middle half of that block at the receiver. The block and its
// size come from the monitor, so the dropout meets the frame whatever the
// transmitter held ahead of it.
task automatic air_aim_dropout(int unsigned m);
  real samples_per_symbol = real'(SAMPLE_HZ) * real'(session_div) / real'(SYM_RATE_MAX_HZ);
  int unsigned round = air_aim_round;
  air_block seen = null;
  air_aim_target[m] = null;
  while (traffic && round == air_aim_round) begin
    air_block block;
    int unsigned symbols;
    longint unsigned later;
    longint unsigned length;
    @(posedge clk);
    block = air_started[m];
    if (block == null || block == seen) continue;
    seen = block;
    if (block.kind != AIR_START || block.frame_exp) continue;

    // Drop the middle half of the block
    symbols = block_symbols(block.code_rate, block.size);
    later = longint'((real'(AIR_SHAPER_SYMBOLS) + real'(symbols) / 4.0) * samples_per_symbol);
    length = longint'(real'(symbols) / 2.0 * samples_per_symbol);
    channel[m].drop_sent(later, length);
    air_aim_target[m] = block;
    regs[m].rd(CNT_GO_BACK, air_aim_go_backs[m]);
    note($sformatf("dropout of %0d samples from %s aimed at the middle of the start block of %s (%0d symbols, code rate %0d)",
                   length, modem_name[m], block.text(), symbols, block.code_rate));
    return;
  end
endtask

// One aimed dropout per direction in the traffic of a phase
task automatic air_aim_start();
  air_aim_round++;
  for (int m = 0; m < 2; m++) begin
    automatic int unsigned sender = m;
    fork
      air_aim_dropout(sender);
    join_none
  end
endtask

// After the phase, each sender whose SEQ frame was hit must have gone back
task automatic air_aim_check();
  air_aim_round++;
  for (int m = 0; m < 2; m++) begin
    logic [31:0] go_backs;
    if (air_aim_target[m] == null) begin
      fail($sformatf("no SEQ frame from %s went on air to aim a dropout at", modem_name[m]));
      continue;
    end
    regs[m].rd(CNT_GO_BACK, go_backs);
    note($sformatf("%s: %0d go-backs after the dropout aimed at %s", modem_name[m], go_backs - air_aim_go_backs[m],
                   air_aim_target[m].text()));
    if (go_backs == air_aim_go_backs[m]) begin
      fail($sformatf("%s did not go back after the dropout aimed at %s", modem_name[m], air_aim_target[m].text()));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Words of the link chapter's control word table
// ---------------------------------------------------------------------------

function automatic logic [31:0] hail_word(int unsigned session, logic [15:0] address);
  return {4'(mg_pkg::CW_HAIL), 4'(session), 1'b1, 7'd0, address};
endfunction

function automatic logic [31:0] turn_word(int unsigned session);
  return {4'(mg_pkg::CW_TURN), 4'(session), 1'b1, 23'd0};
endfunction

function automatic logic [31:0] teardown_word(int unsigned session, int unsigned cause);
  return {4'(mg_pkg::CW_TEARDOWN), 4'(session), 3'(cause), 21'd0};
endfunction

function automatic logic [31:0] reject_word(int unsigned session, int unsigned tag, int unsigned cause);
  return {4'(mg_pkg::CW_ACCEPT), 4'(session), 1'b0, 2'(tag), 3'(cause), 18'd0};
endfunction

// A word of the control word table that names a session (types 1 to 8)
function automatic bit names_session(logic [31:0] word, int unsigned session);
  return word[31:28] >= 1 && word[31:28] <= 8 && word[27:24] == 4'(session);
endfunction

function automatic int unsigned idle_symbols(logic [31:0] phy_value);
  return phy_value[9:8] inside {MOD_BPSK, MOD_DBPSK} ? AIR_IDLE_BPSK : AIR_IDLE_QPSK;
endfunction

function automatic int unsigned air_leadin_blocks(int unsigned symbols, int unsigned per_block);
  int unsigned blocks = (symbols + per_block - 1) / per_block;
  return blocks == 0 ? 1 : blocks;
endfunction

// ---------------------------------------------------------------------------
// Hail bursts
// ---------------------------------------------------------------------------

// A hail burst of a caller is its lead-in, the hail, idle blocks if any, the
// turn word and then idle blocks only (at least two). A monitor that loses,
// adds or misreads a block fails this.
function automatic void check_hail_burst(int unsigned m, air_burst burst, int unsigned session, string what);
  int unsigned leadin_blocks = air_leadin_blocks(setup[m].tx0[15:0], idle_symbols(setup[m].hail_phy));
  int unsigned i = 0;
  int unsigned after = 0;
  string expected;
  bit good = 1'b1;
  expected = $sformatf("Lx%0d C[%08h] (I...) C[%08h] I I (I...)", leadin_blocks,
                       hail_word(session, setup[m].peer_addr), turn_word(session));
  for (int unsigned n = 0; n < leadin_blocks; n++) begin
    if (i >= burst.blocks.size() || burst.blocks[i].kind != AIR_LEADIN) good = 1'b0;
    i++;
  end
  if (i >= burst.blocks.size() || burst.blocks[i].kind != AIR_CONTROL || burst.blocks[i].words.size() != 1
      || burst.blocks[i].words[0] != hail_word(session, setup[m].peer_addr)) good = 1'b0;
  i++;
  while (i < burst.blocks.size() && burst.blocks[i].kind == AIR_IDLE) i++;
  if (i >= burst.blocks.size() || burst.blocks[i].kind != AIR_CONTROL || burst.blocks[i].words.size() != 1
      || burst.blocks[i].words[0] != turn_word(session)) good = 1'b0;
  i++;
  for (int unsigned n = i; n < burst.blocks.size(); n++) begin
    if (burst.blocks[n].kind != AIR_IDLE) good = 1'b0;
    after++;
  end
  if (after < 2) good = 1'b0;
  if (!good) begin
    fail($sformatf("%s: %s burst %0d is %s, expected %s", modem_name[m], what, burst.index, burst.text(),
                   expected));
  end else begin
    progress($sformatf("%s: %s burst %0d is a hail burst of session %0d, %0d lead-in blocks, %0d blocks after the turn word",
                       modem_name[m], what, burst.index, session, leadin_blocks, after));
  end
endfunction

// A hail burst word by word: the lead-in, the hail alone in word 0, one idle
// block, the turn word of the hail's session alone, then two idle blocks. The
// turn word must be queued after the hail has left.
function automatic void check_hail_burst_exact(int unsigned m, air_burst burst, int unsigned leadin_blocks,
                                               logic [15:0] called);
  int unsigned leadins = 0;
  int turn, turn_slot;
  logic [3:0] session;
  logic [31:0] expected_turn;
  string where = $sformatf("%s burst %0d at %0d", modem_name[m], burst.index, burst.on);
  while (leadins < burst.blocks.size() && burst.blocks[leadins].kind == AIR_LEADIN) leadins++;
  if (leadins != leadin_blocks) begin
    fail($sformatf("%s: %0d lead-in blocks, expected %0d", where, leadins, leadin_blocks));
    return;
  end
  if (burst.blocks.size() < leadins + 3) begin
    fail($sformatf("%s: %0d blocks, too short for a hail and a turn word", where, burst.blocks.size()));
    return;
  end

  // Hail alone in the first block after the lead-in
  begin
    air_block hail = burst.blocks[leadins];
    session = hail.slots[0][27:24];
    if (hail.kind != AIR_CONTROL || hail.slots[0][31:28] != mg_pkg::CW_HAIL || hail.slots[0][23:16] != 8'h80
        || hail.slots[0][15:0] != called || hail.slots[14:1] != '0) begin
      fail($sformatf("%s: block after the lead-in is %s, expected a hail of 0x%04h alone", where, hail.text(),
                     called));
      return;
    end
  end

  // Turn word of the hail's session alone, after one idle block
  burst.find_turn(turn, turn_slot);
  if (turn < 0) begin
    fail($sformatf("%s: no turn word on air", where));
    return;
  end
  if (turn != leadins + 2) begin
    fail($sformatf("%s: turn word in block %0d after the lead-in, expected block 3 (hail, idle, turn)", where,
                   turn - leadins + 1));
  end
  for (int i = leadins + 1; i < turn; i++) begin
    if (burst.blocks[i].kind != AIR_IDLE) begin
      fail($sformatf("%s: %s between the hail and the turn word", where, burst.blocks[i].text()));
    end
  end
  expected_turn = turn_word(session);
  if (burst.blocks[turn].slots[0] != expected_turn || burst.blocks[turn].slots[14:1] != '0) begin
    fail($sformatf("%s: turn block is %s, expected the turn word 0x%08h alone", where, burst.blocks[turn].text(),
                   expected_turn));
  end

  // The turn word waits until the hail has left
  begin
    longint unsigned queued = 0;
    foreach (air_turn_queued[m][i]) begin
      if (air_turn_queued[m][i] < burst.blocks[turn].start) queued = air_turn_queued[m][i];
    end
    if (queued < burst.on) begin
      fail($sformatf("%s: no turn word queued in the burst before its block", where));
    end else if (queued < burst.blocks[leadins].done) begin
      fail($sformatf("%s: turn word queued at %0d, before the hail left at %0d", where, queued,
                     burst.blocks[leadins].done));
    end
  end

  // Two idle blocks after the turn word, then the end of the burst
  if (burst.blocks.size() != turn + 3) begin
    fail($sformatf("%s: %0d blocks after the block with the turn word, expected 2 (burst ends %0d clocks after it)",
                   where, burst.blocks.size() - turn - 1, burst.off - burst.blocks[turn].done));
  end
  for (int i = turn + 1; i < burst.blocks.size(); i++) begin
    if (burst.blocks[i].kind != AIR_IDLE) begin
      fail($sformatf("%s: block %0d after the turn word is %s, expected idle", where, i - turn,
                     burst.blocks[i].text()));
    end
  end
endfunction

// ---------------------------------------------------------------------------
// Finding bursts
// ---------------------------------------------------------------------------

// First burst that starts at or after a clock and has ended, or null
function automatic air_burst burst_from(int unsigned m, longint unsigned from);
  foreach (air_bursts[m][i]) if (air_bursts[m][i].on >= from) return air_bursts[m][i];
  return null;
endfunction

// First ended burst that carries a word, or null
function automatic air_burst burst_with_word(int unsigned m, logic [31:0] word, longint unsigned from);
  foreach (air_bursts[m][i]) begin
    air_burst burst = air_bursts[m][i];
    if (burst.off < from) continue;
    foreach (burst.blocks[b]) if (burst.blocks[b].has_word(word)) return burst;
  end
  return null;
endfunction

function automatic air_burst burst_before(int unsigned m, air_burst burst);
  if (burst.index < 2) return null;
  return air_bursts[m][burst.index - 2];
endfunction

// Blocks of a burst that belong to an ended session: its frames and its words
function automatic int unsigned old_blocks(int unsigned m, air_burst burst, int unsigned session,
                                           longint unsigned from, bit allow_teardown, string what);
  int unsigned found = 0;
  foreach (burst.blocks[b]) begin
    air_block block = burst.blocks[b];
    if (block.start < from) continue;
    if (block.is_frame() && block.frame_session == int'(session)) begin
      fail($sformatf("%s: %s burst %0d carries block %s of a frame of ended session %0d, %0.1f us into the burst",
                     modem_name[m], what, burst.index, block.text(), session, to_us(block.start - burst.on)));
      found++;
    end
    foreach (block.words[w]) begin
      if (names_session(block.words[w], session)
          && !(allow_teardown && block.words[w][31:28] == mg_pkg::CW_TEARDOWN)) begin
        fail($sformatf("%s: %s burst %0d carries word %08h of ended session %0d, %0.1f us into the burst",
                       modem_name[m], what, burst.index, block.words[w], session,
                       to_us(block.start - burst.on)));
        found++;
      end
    end
  end
  return found;
endfunction

task automatic wait_burst_with_word(int unsigned m, logic [31:0] word, longint unsigned from,
                                    longint unsigned limit, string why);
  longint unsigned start = cycle;
  while (burst_with_word(m, word, from) == null) begin
    @(posedge clk);
    if (cycle - start > limit) stall(why);
  end
endtask

task automatic wait_end(int unsigned m, int unsigned count, longint unsigned limit, string why);
  longint unsigned start = cycle;
  while (end_at[m].size() < count) begin
    @(posedge clk);
    if (cycle - start > limit) stall(why);
  end
endtask
