// Bursts and turns on air

typedef enum int {
  AIR_LEADIN,
  AIR_IDLE,
  AIR_CONTROL,
  AIR_START,
  AIR_CONT
} air_kind_e;

typedef struct {
  air_kind_e kind;
  logic [14:0][31:0] words;
  logic [63:0] header;
  int unsigned index;
  bit replaced;
  longint unsigned start;
  longint unsigned done;
} air_block_t;

class air_burst;
  int unsigned number;
  longint unsigned on;
  longint unsigned off;
  air_block_t blocks[$];
endclass

// Symbols in one idle block, BPSK and QPSK
localparam int unsigned AIR_IDLE_BPSK = 608;
localparam int unsigned AIR_IDLE_QPSK = 304;

// Blocks taken by mg_tx and not yet on air, blocks on air, and bursts
air_block_t air_taken[2][$];
air_block_t air_building[2];
int unsigned air_beats[2] = '{0, 0};
logic [63:0] air_frame_header[2];
int unsigned air_frame_index[2] = '{0, 0};
air_block_t air_current[2];
bit air_current_from_buffer[2] = '{1'b0, 1'b0};
longint unsigned air_boundary[2] = '{0, 0};
int unsigned air_leadin_clocks[2] = '{0, 0};
int unsigned air_block_clocks[2] = '{0, 0};
air_burst air_open[2];
air_burst air_bursts[2][$];
bit air_was_on[2] = '{1'b0, 1'b0};
bit air_print = 1'b0;
int unsigned air_orphans[2] = '{0, 0};

// Turn words as mg_mac queues them, by clock
longint unsigned air_turn_queued[2][$];

// Bursts of a half-duplex session, checked as they close
bit air_session_check = 1'b0;
int unsigned air_session_bursts[2] = '{0, 0};
int unsigned air_session_turns[2] = '{0, 0};
int unsigned air_session_frame_blocks[2] = '{0, 0};

logic air_beat_now[2];
mg_pkg::mg_tx_beat_t air_beat[2];
mg_pkg::mg_tx_evt_t air_evt[2];
logic air_leadin_now[2];

// The block beats and the transmitter's events are read between the units
always_comb begin
  air_beat_now[0] = g_modem[0].u_modem.txb_valid && g_modem[0].u_modem.txb_ready;
  air_beat_now[1] = g_modem[1].u_modem.txb_valid && g_modem[1].u_modem.txb_ready;
  air_beat[0] = g_modem[0].u_modem.txb;
  air_beat[1] = g_modem[1].u_modem.txb;
  air_evt[0] = g_modem[0].u_modem.tx_evt;
  air_evt[1] = g_modem[1].u_modem.tx_evt;
  air_leadin_now[0] = g_modem[0].u_modem.tx_leadin;
  air_leadin_now[1] = g_modem[1].u_modem.tx_leadin;
end

function automatic string air_frame_text(logic [63:0] header);
  return $sformatf("%s %0d len %0d", header[4] ? "EXP" : "SEQ", header[15:8], header[26:16]);
endfunction

function automatic string air_block_text(air_block_t block);
  string text;
  case (block.kind)
    AIR_LEADIN: text = "lead-in";
    AIR_IDLE: text = "idle";
    AIR_CONTROL: begin
      text = "control [";
      for (int w = 0; w < 15; w++) begin
        if (block.words[w] != 0) text = {text, $sformatf(" %08h", block.words[w])};
      end
      text = {text, " ]"};
    end
    AIR_START: text = {"start of ", air_frame_text(block.header)};
    AIR_CONT: text = $sformatf("block %0d of %s", block.index, air_frame_text(block.header));
  endcase
  if (block.replaced) text = {text, " (sent as idle)"};
  return text;
endfunction

function automatic void air_print_burst(int unsigned m, air_burst burst);
  string text = $sformatf("%s burst %0d on air from %0d to %0d, %0d blocks:", modem_name[m], burst.number,
                          burst.on, burst.off, burst.blocks.size());
  foreach (burst.blocks[i]) begin
    text = {text, $sformatf("\n    %0d to %0d  ", burst.blocks[i].start, burst.blocks[i].done),
            air_block_text(burst.blocks[i])};
  end
  note(text);
endfunction

// Block the monitor takes from the beats of mg_cs
function automatic void air_take_beat(int unsigned m);
  mg_pkg::mg_tx_beat_t beat = air_beat[m];
  if (air_beats[m] == 0) begin
    air_building[m] = '{kind: AIR_IDLE, words: '0, header: '0, index: 0, replaced: 1'b0, start: 0, done: 0};
    case (beat.hdr.btype)
      mg_pkg::BLK_CONTROL: air_building[m].kind = AIR_CONTROL;
      mg_pkg::BLK_FRAME_START: begin
        air_building[m].kind = AIR_START;
        air_frame_header[m] = beat.data;
        air_frame_index[m] = 0;
      end
      mg_pkg::BLK_FRAME_CONT: begin
        air_building[m].kind = AIR_CONT;
        air_frame_index[m]++;
      end
      default: air_building[m].kind = AIR_IDLE;
    endcase
    air_building[m].header = air_frame_header[m];
    air_building[m].index = air_frame_index[m];
  end

  // Collect words 0 to 14 of a control block, two per beat
  if (air_building[m].kind == AIR_CONTROL) begin
    if (2 * air_beats[m] < 15) air_building[m].words[2 * air_beats[m]] = beat.data[31:0];
    if (2 * air_beats[m] + 1 < 15) air_building[m].words[2 * air_beats[m] + 1] = beat.data[63:32];
  end
  air_beats[m]++;
  if (beat.last) begin
    air_taken[m].push_back(air_building[m]);
    air_beats[m] = 0;
  end
endfunction

// Block that ends at this boundary, in the order blocks go on air
function automatic void air_block_done(int unsigned m);
  air_block_t block;
  if (air_current_from_buffer[m]) begin
    block = air_current[m];
    block.replaced = air_evt[m].idle_sent;
  end else begin
    block = '{kind: AIR_IDLE, words: '0, header: '0, index: 0, replaced: 1'b0, start: 0, done: 0};
    if (2 * air_leadin_clocks[m] > air_block_clocks[m]) block.kind = AIR_LEADIN;
  end
  block.start = air_boundary[m];
  block.done = cycle;
  if (air_open[m] != null) air_open[m].blocks.push_back(block);
  else air_orphans[m]++;
  air_current_from_buffer[m] = 1'b0;
  air_boundary[m] = cycle;
  air_leadin_clocks[m] = 0;
  air_block_clocks[m] = 0;
endfunction

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    automatic bit on = port_vif[m].tx_on === 1'b1;
    if (rst_n[m] !== 1'b1) begin
      air_taken[m].delete();
      air_beats[m] = 0;
      air_current_from_buffer[m] = 1'b0;
      air_open[m] = null;
      air_was_on[m] = 1'b0;
      continue;
    end

    // Open a burst when tx_on_o rises
    if (on && !air_was_on[m]) begin
      air_open[m] = new();
      air_open[m].number = air_bursts[m].size() + 1;
      air_open[m].on = cycle;
      air_boundary[m] = cycle;
      air_leadin_clocks[m] = 0;
      air_block_clocks[m] = 0;
    end

    if (mac_word_now[m] === 1'b1 && mac_word_value[m][31:28] == mg_pkg::CW_TURN) air_turn_queued[m].push_back(cycle);
    if (air_beat_now[m] === 1'b1) air_take_beat(m);
    air_block_clocks[m]++;
    if (air_leadin_now[m] === 1'b1) air_leadin_clocks[m]++;
    if (air_evt[m].blk_done === 1'b1) air_block_done(m);
    if (air_evt[m].blk_start === 1'b1) begin
      if (air_taken[m].size() == 0) begin
        fail($sformatf("%s: a block from a buffer starts on air that mg_tx never took", modem_name[m]));
      end else begin
        air_current[m] = air_taken[m].pop_front();
        air_current_from_buffer[m] = 1'b1;
      end
    end

    // Close it when tx_on_o falls
    if (!on && air_was_on[m] && air_open[m] != null) begin
      air_open[m].off = cycle;
      air_bursts[m].push_back(air_open[m]);
      if (air_print) air_print_burst(m, air_open[m]);
      if (air_session_check) begin
        air_session_bursts[m]++;
        if (air_check_session_burst(m, air_open[m])) air_session_turns[m]++;
        foreach (air_open[m].blocks[b]) begin
          if (air_open[m].blocks[b].kind inside {AIR_START, AIR_CONT}) air_session_frame_blocks[m]++;
        end
      end
      air_open[m] = null;
    end
    air_was_on[m] = on;
  end
end

// Position in a burst of the first block that carries a turn word, or -1
function automatic int air_turn_block(air_burst burst);
  foreach (burst.blocks[i]) begin
    if (burst.blocks[i].kind == AIR_CONTROL) begin
      for (int w = 0; w < 15; w++) begin
        if (burst.blocks[i].words[w][31:28] == mg_pkg::CW_TURN) return i;
      end
    end
  end
  return -1;
endfunction

function automatic int unsigned air_leadin_blocks(int unsigned symbols, int unsigned per_block);
  int unsigned blocks = (symbols + per_block - 1) / per_block;
  return blocks == 0 ? 1 : blocks;
endfunction

// A hail burst as the link chapter fixes it: the lead-in, the hail alone,
// an idle block, the turn word alone, then two blocks
function automatic void air_check_hail_burst(int unsigned m, air_burst burst, int unsigned leadin_blocks,
                                             logic [15:0] called);
  int unsigned leadins = 0;
  int unsigned turn;
  logic [3:0] session;
  string where = $sformatf("%s burst %0d at %0d", modem_name[m], burst.number, burst.on);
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
    air_block_t hail = burst.blocks[leadins];
    session = hail.words[0][27:24];
    if (hail.kind != AIR_CONTROL || hail.words[0][31:28] != mg_pkg::CW_HAIL || hail.words[0][23:16] != 8'h80
        || hail.words[0][15:0] != called || hail.words[14:1] != '0) begin
      fail($sformatf("%s: block after the lead-in is %s, expected a hail of 0x%04h alone", where,
                     air_block_text(hail), called));
      return;
    end
  end

  // Turn word of the hail's session alone, after one idle block
  begin
    int found = air_turn_block(burst);
    if (found < 0) begin
      fail($sformatf("%s: no turn word on air", where));
      return;
    end
    turn = found;
  end
  if (turn != leadins + 2) begin
    fail($sformatf("%s: turn word in block %0d after the lead-in, expected block 3 (hail, idle, turn)", where,
                   turn - leadins + 1));
  end
  for (int i = leadins + 1; i < turn; i++) begin
    if (burst.blocks[i].kind != AIR_IDLE) begin
      fail($sformatf("%s: %s between the hail and the turn word", where, air_block_text(burst.blocks[i])));
    end
  end
  if (burst.blocks[turn].words[0] != {4'h7, session, 24'h800000} || burst.blocks[turn].words[14:1] != '0) begin
    fail($sformatf("%s: turn block is %s, expected the turn word 0x%08h alone", where,
                   air_block_text(burst.blocks[turn]), {4'h7, session, 24'h800000}));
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
                     air_block_text(burst.blocks[i])));
    end
  end
endfunction

// A half-duplex burst in a session: nothing but two blocks after the turn
// word, and no frame block among them. Returns 1 if the burst had a turn word.
function automatic bit air_check_session_burst(int unsigned m, air_burst burst);
  int turn = air_turn_block(burst);
  string where = $sformatf("%s burst %0d at %0d", modem_name[m], burst.number, burst.on);
  if (turn < 0) return 1'b0;
  if (burst.blocks.size() != turn + 3) begin
    fail($sformatf("%s: %0d blocks after the block with the turn word, expected 2", where,
                   burst.blocks.size() - turn - 1));
  end
  for (int i = turn + 1; i < burst.blocks.size(); i++) begin
    if (burst.blocks[i].kind inside {AIR_START, AIR_CONT}) begin
      fail($sformatf("%s: %s on air %0d blocks after the turn word", where, air_block_text(burst.blocks[i]),
                     i - turn));
    end
  end
  return 1'b1;
endfunction

// Caller hailing in half duplex with nobody answering. The responder is out
// of reset but never programmed, so it stays silent. Every hail burst is
// checked against the link chapter.
task automatic turn_hail_test();
  int unsigned bursts = arg("bursts", 3);
  int unsigned modulation = arg("hail_mod", MOD_BPSK);
  int unsigned per_block = modulation == MOD_QPSK ? AIR_IDLE_QPSK : AIR_IDLE_BPSK;
  int unsigned leadin_blocks;
  longint unsigned limit;
  modem_setup();
  setup[0].full_duplex = 1'b0;
  setup[0].hail_phy = phy(hail_div, modulation, 1);
  leadin_blocks = air_leadin_blocks(leadin, per_block);
  limit = longint'(bursts + 2) * (longint'(setup[0].recovery_us) + 10 * longint'(setup[0].turn[15:0])) * CLOCKS_PER_US
          + 4_000_000;
  air_print = 1'b1;
  reset_both($urandom_range(40, 5));
  host[0].start();
  fork
    host[0].run();
  join_none
  progress($sformatf("caller hailing in %s with a lead-in of %0d symbols (%0d blocks), responder silent",
                     modulation == MOD_QPSK ? "QPSK" : "BPSK", leadin, leadin_blocks));

  begin
    longint unsigned start = cycle;
    while (air_bursts[0].size() < bursts) begin
      @(posedge clk);
      if (cycle - start > limit) stall($sformatf("%0d of %0d hail bursts on air", air_bursts[0].size(), bursts));
    end
  end
  if (host[0].session_ends != 0) fail("hailing ended before the bursts were checked");
  foreach (air_bursts[0][i]) air_check_hail_burst(0, air_bursts[0][i], leadin_blocks, setup[0].peer_addr);
  if (air_orphans[0] != 0) fail($sformatf("%0d block ends outside a burst", air_orphans[0]));
  if (air_bursts[1].size() != 0) fail("the responder transmitted while not programmed");
  progress($sformatf("%0d hail bursts checked", air_bursts[0].size()));
  host[0].halt();
  finish_test();
endtask

// Committed half-duplex session with SEQ frames of the longest length, on a
// channel where each side hears nothing while it transmits. Every frame
// must arrive once, and no frame block may follow a turn word.
task automatic turn_frames_test();
  int unsigned frames = arg("frames", 2);
  int unsigned ends_before;
  modem_setup();
  for (int m = 0; m < 2; m++) setup[m].full_duplex = 1'b0;
  lengths.min_length = arg("min_len", PAYLOAD_BYTES_MAX);
  lengths.edge_percent = 0;
  deafen = arg("deafen", 1) != 0;
  air_print = arg("print_bursts", 1) != 0;
  progress($sformatf("half duplex, bursts of %0d blocks, frames of %0d to %0d bytes, %s while transmitting",
                     setup[0].turn[31:16], lengths.min_length, lengths.max_length,
                     deafen ? "deaf" : "hearing"));
  bring_up();
  for (int m = 0; m < 2; m++) begin
    if (host[m].status & STATUS_FULL_DUPLEX) fail($sformatf("%s: session is full duplex", modem_name[m]));
  end
  ends_before = host[0].session_ends + host[1].session_ends;

  air_session_check = 1'b1;
  traffic = 1'b1;
  for (int m = 0; m < 2; m++) begin
    for (int i = 0; i < frames; i++) begin
      mg_top_frame frame = new(1'b0, m, lengths.pick());
      host[m].queue_seq(frame);
    end
    host[m].kick = 1'b1;
  end
  wait_idle(arg("phase_limit", 20_000_000));
  traffic = 1'b0;

  // Every burst of the session has been checked as it closed
  air_session_check = 1'b0;
  for (int m = 0; m < 2; m++) begin
    progress($sformatf("%s: %0d bursts in the session, %0d with a turn word, %0d frame blocks, %0d samples blanked",
                       modem_name[m], air_session_bursts[m], air_session_turns[m], air_session_frame_blocks[m],
                       blanked[m]));
    if (air_session_turns[m] == 0) fail($sformatf("%s sent no turn word in the session", modem_name[m]));
    if (air_session_frame_blocks[m] < frames * ((lengths.min_length + 12 + 127) / 128)) begin
      fail($sformatf("%s sent %0d frame blocks, fewer than its frames hold", modem_name[m],
                     air_session_frame_blocks[m]));
    end
  end
  if (deafen && (blanked[0] == 0 || blanked[1] == 0)) fail("the channel blanked nothing");
  if (host[0].session_ends + host[1].session_ends != ends_before) fail("the session ended during the traffic");
  modem_finish(1'b0);
endtask

task automatic turns_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "turn_hail": turn_hail_test();
    "turn_frames": turn_frames_test();
    default: found = 1'b0;
  endcase
endtask
