// Host periphery and error containment tests

function automatic mg_top_frame periphery_frame(bit exp, int unsigned source, int unsigned length);
  mg_top_frame frame = new(exp, source, length);
  return frame;
endfunction

function automatic string periphery_modem(int unsigned m);
  return $sformatf("g_modem[%0d]", m);
endfunction


// ---------------------------------------------------------------------------
// Cover points
// ---------------------------------------------------------------------------

int unsigned cover_irq_bit;
bit cover_irq_enabled;
int unsigned cover_parity_kind;
bit cover_parity_pending;
bit cover_parity_session;
int unsigned cover_memory;
int unsigned cover_error_bits;
int unsigned cover_owner;
bit cover_held_double;
int unsigned cover_ring_cause;
int unsigned cover_ring;
int unsigned cover_end_cause;
int unsigned cover_rate_from;
int unsigned cover_rate_to;
int unsigned cover_reset_modem;
bit cover_reset_busy;
int unsigned cover_voted_unit;

// Interrupt bits, each raised masked and unmasked and cleared
covergroup periphery_irq_cover;
  bit_index: coverpoint cover_irq_bit {bins bits[] = {[0 : 9]};}
  enabled: coverpoint cover_irq_enabled;
  bit_by_enable: cross bit_index, enabled;
endgroup

// Parity upsets: live or shadow, value or parity bit, with and without a pending write
covergroup periphery_parity_cover;
  kind: coverpoint cover_parity_kind {bins kinds[] = {[0 : 3]};}
  pending: coverpoint cover_parity_pending;
  session: coverpoint cover_parity_session;
  kind_by_pending: cross kind, pending;
endgroup

// Memory upsets: 0 frame store, 1 decoder codeword buffer;
// owner 0 none, 1 queued SEQ, 2 queued EXP, 3 held SEQ, 4 receive
covergroup periphery_memory_cover;
  // The encoder's codeword buffers have no bins, because the transmit chain gives no path to upset them.
  memory: coverpoint cover_memory {bins frame_store = {0}; bins decoder = {1};}
  error_bits: coverpoint cover_error_bits {bins single = {1}; bins double = {2};}
  owner: coverpoint cover_owner {bins owners[] = {[0 : 4]};}
  held_double: coverpoint cover_held_double {bins fetched_again = {1};}
  // Double errors in the decoder's buffers are injected by the decoder unit tests only.
  memory_by_bits: cross memory, error_bits {ignore_bins decoder_double = binsof (memory.decoder) && binsof (error_bits.double);}
endgroup

covergroup periphery_ring_cover;
  // Only read errors are injected here, and a descriptor read error stops the ring with cause 1, so cause 2 has no bin.
  cause: coverpoint cover_ring_cause {bins read_error = {1}; bins not_owned = {3}; bins too_long = {4};}
  ring: coverpoint cover_ring {bins rings[] = {[0 : 2]};}
endgroup

covergroup periphery_end_cover;
  cause: coverpoint cover_end_cause {bins causes[] = {[1 : 6]};}
endgroup

// Steps of the code rate, coded as 4 * from + to. Adaptation moves one rate
// at a time along 1/2, 2/3, 4/5 and uncoded, so only those six steps have bins.
int unsigned cover_rate_step;

covergroup periphery_rate_cover;
  from_rate: coverpoint cover_rate_from {bins rates[] = {[0 : 3]};}
  to_rate: coverpoint cover_rate_to {bins rates[] = {[0 : 3]};}
  step: coverpoint cover_rate_step {
    bins up_to_2_3 = {4 * RATE_1_2 + RATE_2_3};
    bins up_to_4_5 = {4 * RATE_2_3 + RATE_4_5};
    bins up_to_uncoded = {4 * RATE_4_5 + RATE_UNCODED};
    bins down_to_4_5 = {4 * RATE_UNCODED + RATE_4_5};
    bins down_to_2_3 = {4 * RATE_4_5 + RATE_2_3};
    bins down_to_1_2 = {4 * RATE_2_3 + RATE_1_2};
  }
endgroup

covergroup periphery_reset_cover;
  modem: coverpoint cover_reset_modem {bins modems[] = {[0 : 1]};}
  busy: coverpoint cover_reset_busy;
endgroup

covergroup periphery_voted_cover;
  unit: coverpoint cover_voted_unit {bins arq = {0}; bins mac = {1};}
endgroup

// Configuration writes applied at once with no frame in progress, and held
// over a frame in progress until its end
bit cover_apply_idle;
bit cover_apply_held;

covergroup periphery_apply_cover;
  at_once: coverpoint cover_apply_idle {bins applied = {1};}
  after_frame: coverpoint cover_apply_held {bins applied = {1};}
endgroup

periphery_irq_cover irq_cover = new();
periphery_parity_cover parity_cover = new();
periphery_memory_cover memory_cover = new();
periphery_ring_cover ring_cover = new();
periphery_end_cover end_cover = new();
periphery_rate_cover rate_cover = new();
periphery_reset_cover reset_cover = new();
periphery_voted_cover voted_cover = new();
periphery_apply_cover apply_cover = new();

// Under Verilator the bins go to its coverage file, because it has no
// coverage methods on a coverpoint
`ifndef VERILATOR
// Print every coverpoint and cross for the coverage report
function automatic void periphery_cover_points();
  $display("cover point periphery_irq_cover.bit_index %0.1f", irq_cover.bit_index.get_inst_coverage());
  $display("cover point periphery_irq_cover.bit_by_enable %0.1f", irq_cover.bit_by_enable.get_inst_coverage());
  $display("cover point periphery_parity_cover.kind %0.1f", parity_cover.kind.get_inst_coverage());
  $display("cover point periphery_parity_cover.kind_by_pending %0.1f", parity_cover.kind_by_pending.get_inst_coverage());
  $display("cover point periphery_memory_cover.memory %0.1f", memory_cover.memory.get_inst_coverage());
  $display("cover point periphery_memory_cover.error_bits %0.1f", memory_cover.error_bits.get_inst_coverage());
  $display("cover point periphery_memory_cover.owner %0.1f", memory_cover.owner.get_inst_coverage());
  $display("cover point periphery_memory_cover.memory_by_bits %0.1f", memory_cover.memory_by_bits.get_inst_coverage());
  $display("cover point periphery_memory_cover.held_double %0.1f", memory_cover.held_double.get_inst_coverage());
  $display("cover point periphery_ring_cover.cause %0.1f", ring_cover.cause.get_inst_coverage());
  $display("cover point periphery_end_cover.cause %0.1f", end_cover.cause.get_inst_coverage());
  $display("cover point periphery_rate_cover.step %0.1f", rate_cover.step.get_inst_coverage());
  $display("cover point periphery_reset_cover.modem %0.1f", reset_cover.modem.get_inst_coverage());
  $display("cover point periphery_reset_cover.busy %0.1f", reset_cover.busy.get_inst_coverage());
  $display("cover point periphery_voted_cover.unit %0.1f", voted_cover.unit.get_inst_coverage());
  $display("cover point periphery_apply_cover.at_once %0.1f", apply_cover.at_once.get_inst_coverage());
  $display("cover point periphery_apply_cover.after_frame %0.1f", apply_cover.after_frame.get_inst_coverage());
endfunction

// Print them from every test, also those that end through the session checks
final periphery_cover_points();
`endif

function automatic void periphery_pass();
  progress($sformatf("cover: interrupts %0.0f%%, parity %0.0f%%, memories %0.0f%%, rings %0.0f%%, ends %0.0f%%, rates %0.0f%%, resets %0.0f%%, voted %0.0f%%",
                               irq_cover.get_inst_coverage(), parity_cover.get_inst_coverage(),
                               memory_cover.get_inst_coverage(), ring_cover.get_inst_coverage(),
                               end_cover.get_inst_coverage(), rate_cover.get_inst_coverage(),
                               reset_cover.get_inst_coverage(), voted_cover.get_inst_coverage()));
  progress("done");
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endfunction

function automatic void periphery_cover_memory(int unsigned memory, int unsigned error_bits,
                                               int unsigned owner);
  cover_memory = memory;
  cover_error_bits = error_bits;
  cover_owner = owner;
  memory_cover.sample();
endfunction

// ---------------------------------------------------------------------------
// Monitors
// ---------------------------------------------------------------------------

typedef struct {
  longint unsigned cycle;
  int unsigned id;
  longint unsigned addr;
} periphery_read_t;

bit periphery_watch_reads = 1'b0;
periphery_read_t periphery_reads[2][$];

always @(posedge clk) begin
  if (periphery_watch_reads) begin
    for (int m = 0; m < 2; m++) begin
      if (axi_vif[m].arvalid === 1'b1 && axi_vif[m].arready === 1'b1) begin
        periphery_reads[m].push_back('{cycle, int'(axi_vif[m].arid), longint'(axi_vif[m].araddr)});
      end
    end
  end
end

// Bursts that start at a host address after a clock
function automatic int unsigned periphery_reads_at(int unsigned m, longint unsigned addr,
                                                   longint unsigned after = 0);
  int unsigned count = 0;
  for (int i = 0; i < periphery_reads[m].size(); i++) begin
    if (periphery_reads[m][i].addr == addr && periphery_reads[m][i].cycle > after) count++;
  end
  return count;
endfunction

// Ports of a modem in reset and until the internal release at the second
// rising edge stay quiet, and the DMA manager for one clock more
bit periphery_quiet[2] = '{1'b0, 1'b0};
int unsigned periphery_since_release[2];

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (rst_n[m] !== 1'b1) periphery_since_release[m] = 0;
    else periphery_since_release[m]++;
    if (periphery_quiet[m]) begin
      if (axi_vif[m].arvalid !== 1'b0 || axi_vif[m].awvalid !== 1'b0 || axi_vif[m].wvalid !== 1'b0 ||
          axi_vif[m].rready !== 1'b0 || axi_vif[m].bready !== 1'b0) begin
        fail($sformatf("%s: AXI manager valid or ready high at edge %0d after reset (AR %b AW %b W %b R %b B %b)",
                       modem_name[m], periphery_since_release[m], axi_vif[m].arvalid, axi_vif[m].awvalid,
                       axi_vif[m].wvalid, axi_vif[m].rready, axi_vif[m].bready));
      end
      if (periphery_since_release[m] <= 2) begin
        if (axil_vif[m].awready !== 1'b0 || axil_vif[m].wready !== 1'b0 || axil_vif[m].arready !== 1'b0 ||
            axil_vif[m].bvalid !== 1'b0 || axil_vif[m].rvalid !== 1'b0) begin
          fail($sformatf("%s: register port ready or valid high in reset", modem_name[m]));
        end
        if (port_vif[m].dac_valid !== 1'b0 || port_vif[m].tx_on !== 1'b0 || port_vif[m].dac !== '0) begin
          fail($sformatf("%s: converter output active in reset (valid %b, on %b, sample 0x%06h)",
                         modem_name[m], port_vif[m].dac_valid, port_vif[m].tx_on, port_vif[m].dac));
        end
        if (port_vif[m].irq !== 1'b0) fail($sformatf("%s: irq_o high in reset", modem_name[m]));
      end
      if (periphery_since_release[m] >= 3) periphery_quiet[m] = 1'b0;
    end
  end
end

// ---------------------------------------------------------------------------
// Register and interrupt helpers
// ---------------------------------------------------------------------------

task automatic periphery_counter(int unsigned m, logic [15:0] addr, output int unsigned value);
  logic [31:0] word;
  regs[m].rd(addr, word);
  value = word;
endtask

task automatic periphery_wait_status(int unsigned m, logic [31:0] mask, longint unsigned limit,
                                     output bit seen);
  logic [31:0] value;
  longint unsigned start = cycle;
  seen = 1'b0;
  while (cycle - start < limit) begin
    regs[m].rd(STATUS, value);
    if ((value & mask) == mask) begin
      seen = 1'b1;
      return;
    end
    repeat (64) @(posedge clk);
  end
endtask

task automatic periphery_wait_irq(int unsigned m, logic [31:0] mask, longint unsigned limit,
                                  output bit seen);
  logic [31:0] value;
  longint unsigned start = cycle;
  seen = 1'b0;
  while (cycle - start < limit) begin
    regs[m].rd(IRQ_STATUS, value);
    if (value & mask) begin
      seen = 1'b1;
      return;
    end
    repeat (64) @(posedge clk);
  end
endtask

// irq_o is registered one clock after the status and enable bits
task automatic periphery_check_line(int unsigned m, string when);
  logic [31:0] pending;
  logic [31:0] enabled;
  logic [31:0] again;
  regs[m].rd(IRQ_ENABLE, enabled);
  regs[m].rd(IRQ_STATUS, pending);
  repeat (3) @(posedge clk);
  regs[m].rd(IRQ_STATUS, again);
  if (again == pending && port_vif[m].irq !== ((pending & enabled) != 0)) begin
    fail($sformatf("%s %s: irq_o %b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", modem_name[m],
                   when, port_vif[m].irq, pending, enabled));
  end
endtask

// A raised status bit: the mask decides irq_o, other bits and wrong byte
// strobes leave it, and writing one clears it
task automatic periphery_check_irq_bit(int unsigned m, int unsigned index);
  logic [31:0] bit_mask = 32'h1 << index;
  logic [31:0] value;
  logic [3:0] wrong_lane = index < 8 ? 4'b1110 : 4'b1101;
  logic [3:0] right_lane = index < 8 ? 4'b0001 : 4'b0010;
  bit ok;

  regs[m].rd(IRQ_STATUS, value);
  if (!(value & bit_mask)) begin
    fail($sformatf("%s: IRQ_STATUS bit %0d not set after its event", modem_name[m], index));
    return;
  end

  // Masked, then enabled
  regs[m].wr(IRQ_ENABLE, IRQ_ALL & ~bit_mask & 32'($urandom));
  periphery_check_line(m, $sformatf("bit %0d masked", index));
  cover_irq_bit = index;
  cover_irq_enabled = 1'b0;
  irq_cover.sample();
  regs[m].wr(IRQ_ENABLE, bit_mask);
  repeat (3) @(posedge clk);
  if (port_vif[m].irq !== 1'b1) fail($sformatf("%s: irq_o low with bit %0d set and enabled", modem_name[m], index));
  cover_irq_enabled = 1'b1;
  irq_cover.sample();

  // Writes that must not clear it. Ones go only to bits now clear, so other
  // pending events stay for their own checks.
  regs[m].rd(IRQ_STATUS, value);
  regs[m].wr(IRQ_STATUS, IRQ_ALL & ~bit_mask & ~value);
  regs[m].write(IRQ_STATUS, bit_mask, wrong_lane, ok);
  regs[m].rd(IRQ_STATUS, value);
  if (!(value & bit_mask)) fail($sformatf("%s: bit %0d cleared by a write of other bits or byte lanes", modem_name[m], index));

  // Write one to clear
  regs[m].write(IRQ_STATUS, bit_mask, right_lane, ok);
  repeat (3) @(posedge clk);
  regs[m].rd(IRQ_STATUS, value);
  if (value & bit_mask) begin
    note($sformatf("%s: bit %0d set again after clearing (its event recurred)", modem_name[m], index));
  end else if (port_vif[m].irq !== 1'b0) begin
    fail($sformatf("%s: irq_o high after bit %0d was cleared with only it enabled", modem_name[m], index));
  end
  regs[m].wr(IRQ_ENABLE, 0);
  progress($sformatf("%s: interrupt bit %0d checked with its mask and clear", modem_name[m], index));
endtask

// ---------------------------------------------------------------------------
// Host-side helpers for tests without the host loop
// ---------------------------------------------------------------------------

// Configure, leave the link disabled and set up the rings
task automatic periphery_quiet_start(int unsigned m, logic [31:0] mode);
  host[m].configure();
  regs[m].wr(CFG_MODE, mode);
  host[m].setup_rings();
endtask

task automatic periphery_wait_buffers(int unsigned m);
  bit seen;
  periphery_wait_status(m, STATUS_BUF_READY, 4096, seen);
  if (!seen) fail($sformatf("%s: STATUS.buf_ready not set 4,096 clocks after reset", modem_name[m]));
endtask

// Post one transmit frame. Error 1 makes its first payload word answer
// with an error, 2 its descriptor, 3 leaves the owner bit clear, 4 posts a
// length above the limit.
task automatic periphery_post(int unsigned m, mg_top_ring ring, mg_top_frame frame,
                              int unsigned error = 0, output longint unsigned buffer);
  int unsigned slot = ring.head;
  logic [31:0] ctrl = DESC_OWN | frame.length();
  buffer = host[m].tx_slots.pop_front() + 8 * $urandom_range(768);
  memory[m].write_bytes(buffer, frame.payload);
  memory[m].allow_read(buffer, frame.length() == 0 ? 8 : frame.length());
  if (error == 1) memory[m].add_error(buffer, 8, 1'b0);
  if (error == 2) memory[m].add_error(ring.desc(slot), DESC_BYTES, 1'b0);
  if (error == 3) ctrl = frame.length();
  if (error == 4) ctrl = DESC_OWN | 2041;
  host[m].write_desc(ring, slot, buffer, ctrl);
  ring.frames[slot] = frame;
  ring.buffers[slot] = buffer;
  board.submit(frame);
  ring.head = (ring.head + 1) % ring.size();
  ring.handed++;
  regs[m].wr(ring.regs + RING_HEAD, ring.head);
endtask

// ---------------------------------------------------------------------------
// Frame store and codeword buffer access
// ---------------------------------------------------------------------------

typedef mg_macro_backdoor_pkg::macro_handle periphery_macro_t;

typedef struct {
  periphery_macro_t macro;
  int unsigned addr;
  logic [63:0] original;
  longint unsigned cycle;
  int unsigned bit_index;
} periphery_upset_t;

function automatic void periphery_macros(int unsigned m, int unsigned depth, int unsigned width,
                                         string part, output periphery_macro_t found[$]);
  periphery_macro_t all[$];
  mg_macro_backdoor_pkg::find_macros(depth, width, all);
  found.delete();
  foreach (all[i]) begin
    if (has_text(all[i].path, periphery_modem(m)) && has_text(all[i].path, part)) found.push_back(all[i]);
  end
endfunction

// Bits of a decoder codeword tile that hold word bits, from its column index
function automatic int unsigned periphery_used_bits(periphery_macro_t macro);
  string path = macro.path;
  for (int i = 0; i + 6 <= path.len(); i++) begin
    if (path.substr(i, i + 5) == "g_col[") begin
      int unsigned column = path.substr(i + 6, i + 6).atoi();
      int unsigned left = mg_top_probe_pkg::DECODER_CODEWORD_BITS - macro.width * column;
      return left < macro.width ? left : macro.width;
    end
  end
  return macro.width;
endfunction

// Column part of a macro tile's path
function automatic string periphery_tile(string path);
  for (int i = 0; i + 6 <= path.len(); i++) begin
    if (path.substr(i, i + 5) == "g_col[") return path.substr(i, i + 7);
  end
  return path;
endfunction

// Path of the memory a macro tile belongs to
function automatic string periphery_word_of(string path);
  for (int i = 0; i + 7 <= path.len(); i++) begin
    if (path.substr(i, i + 6) == "g_macro") return path.substr(0, i - 1);
  end
  return path;
endfunction

// Every macro shape of one modem, once per run
function automatic void periphery_inventory(int unsigned m);
  int unsigned counts[string];
  string examples[string];
  foreach (mg_macro_backdoor_pkg::macros[i]) begin
    periphery_macro_t macro = mg_macro_backdoor_pkg::macros[i];
    string shape = $sformatf("%0dx%0d", macro.depth, macro.width);
    if (!has_text(macro.path, periphery_modem(m))) continue;
    if (!counts.exists(shape)) begin
      counts[shape] = 0;
      examples[shape] = macro.path;
    end
    counts[shape]++;
  end
  foreach (counts[shape]) note($sformatf("%s macros %s: %0d, such as %s", modem_name[m], shape, counts[shape], examples[shape]));
endfunction

function automatic void periphery_record(periphery_macro_t list[$], bit on);
  foreach (list[i]) begin
    list[i].record_accesses = on;
    if (on) list[i].accesses.delete();
  end
endfunction

// Macros written since a clock
function automatic void periphery_written(periphery_macro_t list[$], longint unsigned since,
                                          output periphery_macro_t found[$]);
  found.delete();
  foreach (list[i]) begin
    foreach (list[i].accesses[k]) begin
      if (list[i].accesses[k].write && list[i].accesses[k].cycle >= since) begin
        found.push_back(list[i]);
        break;
      end
    end
  end
endfunction

function automatic bit periphery_was_written(periphery_macro_t macro, int unsigned addr,
                                             longint unsigned since);
  foreach (macro.accesses[k]) begin
    if (macro.accesses[k].write && macro.accesses[k].addr == addr && macro.accesses[k].cycle >= since) return 1'b1;
  end
  return 1'b0;
endfunction

// Payload words written since a clock
function automatic void periphery_written_words(periphery_macro_t macro, longint unsigned since,
                                                output int unsigned words[$]);
  bit seen[int unsigned];
  words.delete();
  foreach (macro.accesses[k]) begin
    if (macro.accesses[k].write && macro.accesses[k].cycle >= since && macro.accesses[k].addr % 256 != 0 &&
        !seen.exists(macro.accesses[k].addr)) begin
      seen[macro.accesses[k].addr] = 1'b1;
      words.push_back(macro.accesses[k].addr);
    end
  end
endfunction

// Last access to every address, as +1 for a write and -1 for a read
function automatic void periphery_last_access(periphery_macro_t macro, output int last[int unsigned]);
  last.delete();
  foreach (macro.accesses[k]) last[macro.accesses[k].addr] = macro.accesses[k].write ? 1 : -1;
endfunction

// First access to an address after a clock: 1 write, -1 read, 0 none
function automatic int periphery_next_access(periphery_macro_t macro, int unsigned addr,
                                             longint unsigned after);
  foreach (macro.accesses[k]) begin
    if (macro.accesses[k].addr == addr && macro.accesses[k].cycle > after) return macro.accesses[k].write ? 1 : -1;
  end
  return 0;
endfunction

function automatic periphery_upset_t periphery_flip(periphery_macro_t macro, int unsigned addr,
                                                   int unsigned bits, int unsigned used = 0);
  periphery_upset_t upset;
  int unsigned first = $urandom_range((used == 0 ? macro.width : used) - 1);
  upset.macro = macro;
  upset.addr = addr;
  upset.original = macro.peek(addr);
  upset.cycle = cycle;
  upset.bit_index = first;

  // The shared backdoor peeks and pokes 64 bits, so wider words go through the wide probe
  if (macro.width > 64) begin
    mg_top_probe_pkg::wide_handle wide = mg_top_probe_pkg::find_wide(macro.path);
    if (wide == null) begin
      fail($sformatf("no wide probe for %s", macro.path));
      return upset;
    end
    wide.flip(addr, first);
    if (bits > 1) wide.flip(addr, (first + $urandom_range(macro.width - 1, 1)) % macro.width);
    return upset;
  end
  macro.flip(addr, first);
  if (bits > 1) macro.flip(addr, (first + $urandom_range(macro.width - 1, 1)) % macro.width);
  return upset;
endfunction

// Frame store buffer of a word, from the pair index in its macro path
function automatic int periphery_buffer_of(string path, int unsigned addr);
  for (int i = 0; i + 7 <= path.len(); i++) begin
    if (path.substr(i, i + 6) == "g_pair[") begin
      int close = i + 7;
      while (close < path.len() && path[close] != "]") close++;
      return mg_pkg::BUFS_PER_PAIR * path.substr(i + 7, close - 1).atoi() + addr / mg_pkg::BUF_WORDS;
    end
  end
  return -1;
endfunction

// Double flip in the frame written first since a clock
function automatic bit periphery_flip_written(periphery_macro_t list[$], longint unsigned since, string what,
                                              output periphery_upset_t upset);
  periphery_macro_t first_macro;
  longint unsigned first_cycle[int];
  int first_slot = -1;
  int unsigned candidates[$];
  string buffers = "";

  // Find the first write to each buffer, and the earliest of them
  foreach (list[i]) begin
    foreach (list[i].accesses[k]) begin
      int buffer;
      if (!list[i].accesses[k].write || list[i].accesses[k].cycle < since) continue;
      buffer = periphery_buffer_of(list[i].path, list[i].accesses[k].addr);
      if (!first_cycle.exists(buffer) || list[i].accesses[k].cycle < first_cycle[buffer]) begin
        first_cycle[buffer] = list[i].accesses[k].cycle;
      end
      if (first_macro == null || list[i].accesses[k].cycle < first_cycle[first_slot]) begin
        first_macro = list[i];
        first_slot = buffer;
      end
    end
  end
  foreach (first_cycle[buffer]) buffers = {buffers, $sformatf(" %0d@%0d", buffer, first_cycle[buffer])};
  progress($sformatf("%s: frame store buffers written since clock %0d (buffer@first write):%s", what, since, buffers));
  if (first_macro == null) begin
    fail($sformatf("%s: no frame store word written since clock %0d, so no double error was made", what, since));
    return 1'b0;
  end

  // Take payload words of that buffer only, because later buffers can hold copies the receiver dropped
  periphery_written_words(first_macro, since, candidates);
  candidates = candidates.find(addr) with (periphery_buffer_of(first_macro.path, addr) == first_slot);
  if (candidates.size() == 0) begin
    fail($sformatf("%s: no payload word of buffer %0d written since clock %0d, so no double error was made", what,
                   first_slot, since));
    return 1'b0;
  end
  upset = periphery_flip(first_macro, candidates[$urandom_range(candidates.size() - 1)], 2);
  progress($sformatf("%s: double flip at clock %0d in buffer %0d, word %0d (address %0d of %s), %0d candidate words",
                     what, upset.cycle, first_slot, upset.addr % mg_pkg::BUF_WORDS, upset.addr, first_macro.path,
                     candidates.size()));
  return 1'b1;
endfunction

// ---------------------------------------------------------------------------
// Scrub reads of the frame store
// ---------------------------------------------------------------------------

typedef struct {
  longint unsigned cycle;
  int unsigned buffer;
  int unsigned word;
  mg_pkg::mg_owner_e owner;
  int unsigned length;
} periphery_scrub_read_t;

bit periphery_scrub_watch[2];
periphery_scrub_read_t periphery_scrub_reads[2][$];

logic scrub_idle_now[2];
logic scrub_read_now[2];
logic [mg_pkg::BUF_ID_W-1:0] scrub_buffer_now[2];
logic [mg_pkg::BUF_ADDR_W-1:0] scrub_word_now[2];
mg_pkg::mg_owner_e scrub_owner_now[2];
mg_pkg::mg_len_t scrub_length_now[2];

always_comb begin
  scrub_idle_now[0] = g_modem[0].u_modem.u_buf.scrub_state_q == 0;
  scrub_idle_now[1] = g_modem[1].u_modem.u_buf.scrub_state_q == 0;
  scrub_read_now[0] = g_modem[0].u_modem.u_buf.mem_grant[mg_pkg::MEM_CLIENTS];
  scrub_read_now[1] = g_modem[1].u_modem.u_buf.mem_grant[mg_pkg::MEM_CLIENTS];
  scrub_buffer_now[0] = g_modem[0].u_modem.u_buf.scrub_buf_q;
  scrub_buffer_now[1] = g_modem[1].u_modem.u_buf.scrub_buf_q;
  scrub_word_now[0] = g_modem[0].u_modem.u_buf.scrub_word_q;
  scrub_word_now[1] = g_modem[1].u_modem.u_buf.scrub_word_q;
  scrub_owner_now[0] = g_modem[0].u_modem.u_buf.owner_q[g_modem[0].u_modem.u_buf.scrub_buf_q];
  scrub_owner_now[1] = g_modem[1].u_modem.u_buf.owner_q[g_modem[1].u_modem.u_buf.scrub_buf_q];
  scrub_length_now[0] = g_modem[0].u_modem.u_buf.len_q[g_modem[0].u_modem.u_buf.scrub_buf_q];
  scrub_length_now[1] = g_modem[1].u_modem.u_buf.len_q[g_modem[1].u_modem.u_buf.scrub_buf_q];
end

// Record each scrub read as it is granted, with the owner and length of its
// buffer at the step that chose it, the last clock the scrub was idle. A
// release can still fall between the step and the grant.
mg_pkg::mg_owner_e scrub_step_owner[2];
int unsigned scrub_step_length[2];

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (periphery_scrub_watch[m] && scrub_read_now[m] === 1'b1) begin
      periphery_scrub_reads[m].push_back('{cycle: cycle, buffer: scrub_buffer_now[m], word: scrub_word_now[m],
                                           owner: scrub_step_owner[m], length: scrub_step_length[m]});
    end
    if (scrub_idle_now[m] === 1'b1) begin
      scrub_step_owner[m] = scrub_owner_now[m];
      scrub_step_length[m] = scrub_length_now[m];
    end
  end
end

function automatic void periphery_scrub_start(int unsigned m);
  periphery_scrub_reads[m].delete();
  periphery_scrub_watch[m] = 1'b1;
endfunction

// Check the scrub reads since the start of the watch against the frame store
// chapter and report them by buffer. A read must fall in a buffer that was
// queued, held or awaiting delivery at its step, at a word from 0 to
// ceil(len/8), and must follow the previous read of the scrub or start a
// buffer at word 0. A buffer starts again at word 0 only after the walk has
// stepped through every other buffer, which takes at least one step of 64
// clocks per buffer.
function automatic void periphery_scrub_report(int unsigned m, periphery_macro_t list[$], longint unsigned since,
                                               string what);
  int unsigned reads[int];
  int unsigned passes[int];
  int unsigned last_word[int];
  longint unsigned last_cycle[int];
  string owners[int];
  bit written[int];
  int unsigned outside = 0;
  int unsigned early = 0;
  int unsigned unwritten = 0;
  longint unsigned minimum_lap = 64 * (longint'(NUM_BUFS) - 1);
  periphery_scrub_read_t previous;
  bit have_previous = 1'b0;
  periphery_scrub_watch[m] = 1'b0;

  // Buffers written since the mark
  foreach (list[i]) begin
    foreach (list[i].accesses[k]) begin
      if (list[i].accesses[k].write && list[i].accesses[k].cycle >= since) begin
        written[periphery_buffer_of(list[i].path, list[i].accesses[k].addr)] = 1'b1;
      end
    end
  end

  foreach (periphery_scrub_reads[m][k]) begin
    periphery_scrub_read_t read = periphery_scrub_reads[m][k];
    int buffer = read.buffer;
    if (!(read.owner inside {mg_pkg::OWN_SEQ_QUEUE, mg_pkg::OWN_EXP_QUEUE, mg_pkg::OWN_HELD, mg_pkg::OWN_RX_DELIVERY})
        || read.word > (read.length + 7) / 8) begin
      if (outside == 0) begin
        fail($sformatf("%s: scrub read buffer %0d word %0d owned by %s with length %0d at clock %0d", what,
                       buffer, read.word, read.owner.name(), read.length, read.cycle));
      end
      outside++;
    end
    if (have_previous && read.word != 0 && !(read.buffer == previous.buffer && read.word == previous.word + 1)) begin
      fail($sformatf("%s: scrub read buffer %0d word %0d at clock %0d after buffer %0d word %0d", what, buffer,
                     read.word, read.cycle, previous.buffer, previous.word));
    end
    if (read.word == 0 && last_cycle.exists(buffer) && read.cycle - last_cycle[buffer] < minimum_lap) begin
      if (early == 0) begin
        fail($sformatf("%s: scrub started buffer %0d again %0d clocks after its last read, under one step per buffer",
                       what, buffer, read.cycle - last_cycle[buffer]));
      end
      early++;
    end
    if (!reads.exists(buffer)) begin
      reads[buffer] = 0;
      passes[buffer] = 0;
      owners[buffer] = "";
    end
    reads[buffer]++;
    if (read.word == 0) passes[buffer]++;
    if (!has_text(owners[buffer], read.owner.name())) owners[buffer] = {owners[buffer], " ", read.owner.name()};
    last_word[buffer] = read.word;
    last_cycle[buffer] = read.cycle;
    if (!written.exists(buffer)) unwritten++;
    previous = read;
    have_previous = 1'b1;
  end

  progress($sformatf("%s: %0d scrub reads in %0d clocks, %0d of them in buffers not written since clock %0d", what,
                     periphery_scrub_reads[m].size(), cycle - since, unwritten, since));
  foreach (reads[buffer]) begin
    progress($sformatf("%s: scrub of buffer %0d: %0d reads, %0d starts at word 0, last word %0d, owner%s, %s", what,
                       buffer, reads[buffer], passes[buffer], last_word[buffer], owners[buffer],
                       written.exists(buffer) ? "written since the mark" : "not written since the mark"));
  end
  periphery_scrub_reads[m].delete();
endfunction

// Buffer b, word w in its macro pair
function automatic int unsigned periphery_store_addr(int unsigned buffer, int unsigned word);
  return 256 * (buffer % 8) + word;
endfunction

// Scrub pass over the buffers and the words below, with margin
function automatic longint unsigned periphery_scrub_pass(int unsigned words);
  return 64 * (longint'(NUM_BUFS) + words) + 4096;
endfunction

// ---------------------------------------------------------------------------
// Snapshot
// ---------------------------------------------------------------------------

task automatic periphery_read_snapshot(int unsigned m, output logic [31:0] scalars[10],
                                       output logic [31:0] symbols[64]);
  for (int k = 0; k < 5; k++) regs[m].rd(SNAP_AGC + 16'(4 * k), scalars[k]);
  for (int k = 0; k < 5; k++) regs[m].rd(16'(snap_tap(k)), scalars[5+k]);
  for (int k = 0; k < 64; k++) regs[m].rd(16'(snap_sym(k)), symbols[k]);
endtask

// Capture during reception, check the freeze and the frequency against the
// channel, report the rest, then release
task automatic periphery_snapshot(int unsigned m, real rs, bit qpsk);
  logic [31:0] first[10];
  logic [31:0] second[10];
  logic [31:0] symbols[64];
  logic [31:0] symbols_again[64];
  logic [31:0] status;
  logic [31:0] command;
  real nco_hz, carrier_hz, offset_hz, modulus, error_power;
  int signed carrier;
  int unsigned differ = 0;

  regs[m].rd(STATUS, status);
  command = $urandom_range(1) ? CMD_CAPTURE : (CMD_CAPTURE | CMD_RELEASE);
  regs[m].wr(CMD, command);
  periphery_read_snapshot(m, first, symbols);
  repeat ($urandom_range(3000, 500)) @(posedge clk);
  periphery_read_snapshot(m, second, symbols_again);
  foreach (first[k]) if (first[k] !== second[k]) fail($sformatf("%s: snapshot scalar %0d moved while captured", modem_name[m], k));
  foreach (symbols[k]) if (symbols[k] !== symbols_again[k]) fail($sformatf("%s: SNAP_SYM[%0d] moved while captured", modem_name[m], k));

  if (first[0] > 4095) fail($sformatf("%s: AGC gain code %0d above 4,095", modem_name[m], first[0]));
  nco_hz = real'($signed(first[1])) * real'(SAMPLE_HZ) / 4294967296.0;
  carrier = int'({{8{first[4][23]}}, first[4][23:0]});
  carrier_hz = real'(carrier) * rs / 16777216.0;
  offset_hz = channel[1-m].channel.cfo_hz;
  modulus = 0.0;
  error_power = 0.0;
  foreach (symbols[k]) begin
    real re = real'($signed(symbols[k][15:0]));
    real im = real'($signed(symbols[k][31:16]));
    real ideal_re = qpsk ? (re < 0 ? -2048.0 : 2048.0) : (re < 0 ? -2896.0 : 2896.0);
    real ideal_im = qpsk ? (im < 0 ? -2048.0 : 2048.0) : 0.0;
    modulus += $sqrt(re * re + im * im) / 64.0;
    error_power += ((re - ideal_re) ** 2 + (im - ideal_im) ** 2) / 64.0;
  end
  progress($sformatf("%s snapshot: AGC %0d, NCO %0.0f Hz, carrier loop %0.0f Hz, channel %0.0f Hz, timing mu %0d, timing frequency %0d, taps %08h %08h %08h %08h %08h, mean modulus %0.0f, EVM %0.1f dB%s",
                               modem_name[m], first[0], nco_hz, carrier_hz, offset_hz, first[2][15:0],
                               $signed(first[3][23:0]), first[5], first[6], first[7], first[8], first[9],
                               modulus, 10.0 * $log10(error_power / 8388608.0 + 1.0e-12),
                               status & STATUS_TRK_LOCK ? ", locked" : ", not locked"));

  // In lock the tracking loops have pulled in the hand-off error of up to 0.1 Rs
  if (status & STATUS_TRK_LOCK) begin
    if ((nco_hz + carrier_hz - offset_hz) > 0.1 * rs || (offset_hz - nco_hz - carrier_hz) > 0.1 * rs) begin
      fail($sformatf("%s: frequency estimate %0.0f Hz in lock, channel offset %0.0f Hz, more than 0.1 Rs apart",
                     modem_name[m], nco_hz + carrier_hz, offset_hz));
    end
  end

  // Released, the symbols follow the modem again
  regs[m].wr(CMD, CMD_RELEASE);
  repeat (3000) @(posedge clk);
  for (int k = 0; k < 64; k++) begin
    regs[m].rd(16'(snap_sym(k)), symbols_again[k]);
    if (symbols_again[k] !== symbols[k]) differ++;
  end
  regs[m].rd(STATUS, status);
  if ((status & STATUS_TRK_LOCK) && differ == 0) fail($sformatf("%s: symbols did not move after release in lock", modem_name[m]));
endtask

// ---------------------------------------------------------------------------
// Interrupt sources, masks and clearing
// ---------------------------------------------------------------------------

task automatic periphery_irq_test();
  mg_top_probe_pkg::cfg_handle cfg;
  periphery_macro_t store[$];
  periphery_macro_t pair[$];
  mg_top_frame frame;
  longint unsigned buffer;
  longint unsigned mark;
  bit seen;
  int unsigned m = $urandom_range(1);

  progress("interrupt sources without a session");
  modem_setup();
  reset_both(10);
  periphery_quiet_start(m, MODE_SCRUB);
  periphery_wait_buffers(m);
  regs[m].wr(IRQ_STATUS, IRQ_ALL);
  regs[m].wr(IRQ_ENABLE, 0);
  cfg = mg_top_probe_pkg::find_cfg(periphery_modem(m));
  if (cfg == null) begin
    fail("no configuration probe in mg_host");
    periphery_pass();
  end

  // live_parity and shadow_parity
  @(negedge clk);
  cfg.upset(0, 2, $urandom_range(31));
  periphery_wait_irq(m, IRQ_LIVE_PARITY, 200, seen);
  periphery_check_irq_bit(m, 6);
  @(negedge clk);
  cfg.upset(1, 2, $urandom_range(31));
  periphery_wait_irq(m, IRQ_SHADOW_PARITY, 200, seen);
  periphery_check_irq_bit(m, 7);
  regs[m].wr(CFG_FWD_FREQ, setup[m].fwd_freq);

  // dma_error from a descriptor the host does not own
  frame = new(1'b1, m, 64);
  periphery_post(m, host[m].exp_ring, frame, 3, buffer);
  periphery_wait_irq(m, IRQ_DMA_ERROR, 20000, seen);
  periphery_check_irq_bit(m, 5);

  // double_error from a queued SEQ frame
  store.delete();
  periphery_macros(m, 2048, 39, "", store);
  mark = cycle;
  periphery_record(store, 1'b1);
  frame = new(1'b0, m, 200);
  periphery_post(m, host[m].seq_ring, frame, 0, buffer);
  repeat (20000) @(posedge clk);
  periphery_written(store, mark, pair);
  if (pair.size() == 0) begin
    fail("no frame store write seen for a posted frame");
  end else begin
    void'(periphery_flip(pair[0], periphery_store_addr(0, 1), 2));
    periphery_cover_memory(0, 2, 1);
    periphery_wait_irq(m, IRQ_DOUBLE_ERROR, periphery_scrub_pass(32), seen);
    periphery_check_irq_bit(m, 8);
  end
  periphery_record(store, 1'b0);

  // The other six need a session
  if (arg("session", 0)) begin
    progress("interrupt sources of a session");
    setup[1].rx_supply = 2;
    setup[0].auto_rehail = 1'b1;
    bring_up();

    // The host models stand still here, so the stall watchdog would see no progress
    traffic = 1'b0;
    halt_hosts();
    for (int k = 0; k < 2; k++) regs[k].wr(IRQ_STATUS, IRQ_ALL);
    begin
      mg_top_frame seq_frame = new(1'b0, 0, 100);
      mg_top_frame exp_frame = new(1'b1, 0, 100);
      host[0].queue_seq(seq_frame);
      host[0].queue_exp(exp_frame);
      for (int k = 0; k < 3; k++) host[0].queue_seq(periphery_frame(1'b0, 0, 100));
      host[0].feed(host[0].seq_ring, host[0].seq_pending);
      host[0].feed(host[0].exp_ring, host[0].exp_pending);
    end
    periphery_wait_irq(0, IRQ_SEQ_DONE, 4_000_000, seen);
    periphery_check_irq_bit(0, 0);
    periphery_wait_irq(0, IRQ_EXP_DONE, 4_000_000, seen);
    periphery_check_irq_bit(0, 1);
    periphery_wait_irq(1, IRQ_RX_DONE, 4_000_000, seen);
    periphery_check_irq_bit(1, 2);
    periphery_wait_irq(1, IRQ_RX_WAITING, 4_000_000, seen);
    periphery_check_irq_bit(1, 9);

    // The bits were cleared here, not by the host model, so tell it they were seen
    for (int k = 0; k < 2; k++) begin
      host[k].seq_ring.irq_seen = 1'b1;
      host[k].exp_ring.irq_seen = 1'b1;
      host[k].rx_ring.irq_seen = 1'b1;
    end
    traffic = 1'b1;
    start_hosts();
    wait_idle(arg("phase_limit", 20_000_000));
    halt_hosts();
    regs[0].wr(IRQ_STATUS, IRQ_ALL);
    regs[1].wr(IRQ_STATUS, IRQ_ALL);
    regs[0].wr(CMD, CMD_TEARDOWN);
    periphery_wait_irq(0, IRQ_SESSION_END, 4_000_000, seen);
    periphery_check_irq_bit(0, 4);
    begin
      logic [31:0] value;
      regs[0].rd(END_CAUSE, value);
      if (value[2:0] != END_HOST) fail($sformatf("A: END_CAUSE %0d after the teardown command", value[2:0]));
    end
    periphery_wait_irq(0, IRQ_SESSION_UP, arg("session_limit", 4_000_000) * 2, seen);
    periphery_check_irq_bit(0, 3);
    traffic = 1'b0;
  end
  periphery_pass();
endtask

// ---------------------------------------------------------------------------
// Configuration parity
// ---------------------------------------------------------------------------

// Live upsets reload from the shadow, shadow upsets keep the live value
// until the register is written, and a pending write wins over the reload
task automatic periphery_parity_test();
  mg_top_probe_pkg::cfg_handle cfg[2];
  reg_reset_t resets[$];
  int unsigned rounds = arg("rounds", 8);
  bit session = arg("session", 0);

  progress($sformatf("parity upsets, %s", session ? "in a session" : "no session"));
  modem_setup();
  cfg_resets(IS_SMALL, resets);
  if (session) begin
    setup[0].code_rate = RATE_UNCODED;
    setup[1].code_rate = RATE_UNCODED;
    bring_up();
    traffic = 1'b1;
    halt_hosts();
  end else begin
    reset_both(10);
    for (int m = 0; m < 2; m++) periphery_quiet_start(m, MODE_SCRUB);
  end
  for (int m = 0; m < 2; m++) begin
    cfg[m] = mg_top_probe_pkg::find_cfg(periphery_modem(m));
    if (cfg[m] == null) begin
      fail("no configuration probe in mg_host");
      periphery_pass();
    end
  end

  for (int round = 0; round < rounds; round++) begin
    int unsigned m = $urandom_range(1);
    int unsigned kind = round % 4;
    int unsigned index;
    int unsigned bit_index;
    int unsigned count_before, count_after;
    logic [31:0] shadow_before, live_before, value, irq;
    logic [15:0] addr;

    // Timer registers only in a session, so the link carries on
    do index = session ? $urandom_range(13, 9) : $urandom_range(23, 2); while (index == 1);
    addr = CFG_FIRST + 16'(4 * index);
    do bit_index = $urandom_range(31); while (!resets[index].mask[bit_index]);

    regs[m].wr(IRQ_STATUS, IRQ_ALL);
    periphery_counter(m, CNT_PARITY, count_before);
    shadow_before = cfg[m].shadow(index);
    live_before = cfg[m].live(index);
    @(negedge clk);
    cfg[m].upset(kind, index, bit_index);
    cover_parity_kind = kind;
    cover_parity_pending = 1'b0;
    cover_parity_session = session;
    parity_cover.sample();
    repeat (20) @(posedge clk);
    regs[m].rd(IRQ_STATUS, irq);
    periphery_counter(m, CNT_PARITY, count_after);
    if (count_after != count_before + 1) begin
      fail($sformatf("%s: PARITY moved from %0d to %0d on one upset of 0x%03h", modem_name[m], count_before,
                     count_after, addr));
    end
    regs[m].rd(16'(live(addr)), value);
    if (kind == 0 || kind == 2) begin
      if (!(irq & IRQ_LIVE_PARITY) || (irq & IRQ_SHADOW_PARITY)) begin
        fail($sformatf("%s: live upset of 0x%03h gave IRQ_STATUS 0x%03h", modem_name[m], addr, irq));
      end
      if (value !== shadow_before) begin
        fail($sformatf("%s: live copy of 0x%03h reads 0x%08h after an upset, shadow 0x%08h", modem_name[m],
                       addr, value, shadow_before));
      end
    end else begin
      logic [31:0] shadow_value;
      logic [31:0] written = $urandom & resets[index].mask;
      if (!(irq & IRQ_SHADOW_PARITY) || (irq & IRQ_LIVE_PARITY)) begin
        fail($sformatf("%s: shadow upset of 0x%03h gave IRQ_STATUS 0x%03h", modem_name[m], addr, irq));
      end
      if (value !== live_before) begin
        fail($sformatf("%s: live copy of 0x%03h changed to 0x%08h from a failed shadow", modem_name[m], addr,
                       value));
      end
      regs[m].rd(addr, shadow_value);
      if (shadow_value !== (kind == 1 ? shadow_before ^ (32'h1 << bit_index) : shadow_before)) begin
        fail($sformatf("%s: shadow of 0x%03h reads 0x%08h after the upset", modem_name[m], addr, shadow_value));
      end

      // Stays in error, counted once, until written
      regs[m].wr(IRQ_STATUS, IRQ_ALL);
      repeat (2000) @(posedge clk);
      regs[m].rd(IRQ_STATUS, irq);
      periphery_counter(m, CNT_PARITY, count_after);
      regs[m].rd(16'(live(addr)), value);
      if (irq & IRQ_SHADOW_PARITY) fail($sformatf("%s: shadow parity raised again while in error", modem_name[m]));
      if (count_after != count_before + 1) fail($sformatf("%s: PARITY counted the shadow error again", modem_name[m]));
      if (value !== live_before) fail($sformatf("%s: live copy of 0x%03h left its value while the shadow failed", modem_name[m], addr));
      if (session) written = shadow_before;
      regs[m].wr(addr, written);
      if (!session) begin
        repeat (8) @(posedge clk);
        regs[m].rd(16'(live(addr)), value);
        if (value !== written) fail($sformatf("%s: live copy of 0x%03h reads 0x%08h after the shadow was written with 0x%08h", modem_name[m], addr, value, written));
      end
    end
    progress($sformatf("%s: %s upset of 0x%03h bit %0d handled", modem_name[m],
                                 kind == 0 ? "live value" : kind == 1 ? "shadow value" : kind == 2 ? "live parity" : "shadow parity",
                                 addr, bit_index));
  end

  // In a session a write made while a frame is on air waits for its
  // boundary, and a live upset keeps its faulty value until then
  if (session) begin
    int unsigned index = 11;
    logic [15:0] addr = CFG_FIRST + 16'(4 * index);
    logic [31:0] value;
    logic [31:0] shadow_value;
    mg_top_frame frame;
    longint unsigned start;
    regs[0].rd(addr, shadow_value);
    frame = new(1'b0, 0, 400);
    host[0].queue_seq(frame);
    start_hosts();
    start = cycle;
    while (!cfg[0].frame_active() && cycle - start < 4_000_000) @(posedge clk);
    if (!cfg[0].frame_active()) stall("A never started the frame");
    regs[0].wr(addr, shadow_value);
    repeat (20) @(posedge clk);
    if (!cfg[0].frame_active()) fail("the frame ended before the pending write could be checked");
    if (!cfg[0].pending(index)) fail("a write made while a frame is on air is not pending");
    @(negedge clk);
    cfg[0].upset(0, index, 0);
    cover_parity_kind = 0;
    cover_parity_pending = 1'b1;
    cover_parity_session = 1'b1;
    parity_cover.sample();
    repeat (2000) @(posedge clk);
    value = cfg[0].live(index);
    if (cfg[0].frame_active() && value !== (shadow_value ^ 32'h1)) begin
      fail($sformatf("A: live copy with a pending write reads 0x%08h, expected the upset value 0x%08h", value,
                     shadow_value ^ 32'h1));
    end
    start = cycle;
    while (cfg[0].live(index) !== shadow_value && cycle - start < 4_000_000) @(posedge clk);
    value = cfg[0].live(index);
    if (value !== shadow_value) fail("A: the pending value was not applied at the next frame boundary");
    else if (cfg[0].frame_active()) fail("A: the pending value was applied while the frame was on air");
    else progress($sformatf("A: pending write applied %0d clocks later, at the frame boundary", cycle - start));
    wait_idle(arg("phase_limit", 20_000_000));
    traffic = 1'b0;
    halt_hosts();
  end
  periphery_pass();
endtask

// ---------------------------------------------------------------------------
// Frame store scrub and codeword buffers
// ---------------------------------------------------------------------------

task automatic periphery_scrub_test();
  periphery_macro_t store[$];
  periphery_macro_t pair[$];
  periphery_upset_t upsets[$];
  mg_top_frame frames[$];
  longint unsigned addresses[$];
  int unsigned buffers[$];
  int unsigned seq_frames = arg("seq_frames", 2);
  int unsigned exp_frames = 1;
  int unsigned words = 0;
  int unsigned sec_before, sec_after, ded_before, ded_after;
  longint unsigned mark;
  longint unsigned pass;
  bit seen;
  int unsigned m = 0;

  progress("frame store scrub with frames queued and the link off");
  modem_setup();
  if (arg("random_macros", 0)) begin
    foreach (mg_macro_backdoor_pkg::macros[i]) mg_macro_backdoor_pkg::macros[i].randomize_contents();
    progress("every macro filled with random data in reset");
  end
  reset_both(10);
  periphery_inventory(0);
  for (int k = 0; k < 2; k++) periphery_quiet_start(k, MODE_SCRUB);
  periphery_wait_buffers(m);
  periphery_macros(m, 2048, 39, "", store);
  periphery_record(store, 1'b1);
  periphery_watch_reads = 1'b1;
  mark = cycle;

  // SEQ frames first, then EXP, so buffers go out in free-list order. With
  // no session mg_arq takes no frame, and the fetch holds at most three.
  for (int k = 0; k < seq_frames + exp_frames; k++) begin
    mg_top_frame frame = new(k >= seq_frames, m, $urandom_range(600, 9));
    longint unsigned buffer;
    if (k == seq_frames) repeat (20000) @(posedge clk);
    periphery_post(m, k < seq_frames ? host[m].seq_ring : host[m].exp_ring, frame, 0, buffer);
    frames.push_back(frame);
    addresses.push_back(buffer);
    buffers.push_back(k);
    words += frame.words() + 1;
  end
  repeat (20000) @(posedge clk);
  pass = periphery_scrub_pass(words);

  // Layout of the frame store chapter: buffer k of pair 0, words 0 on
  periphery_written(store, mark, pair);
  if (pair.size() != 2) begin
    fail($sformatf("%0d frame store macros written for %0d frames in the first pair, expected 2", pair.size(),
                   frames.size()));
    periphery_pass();
  end
  foreach (frames[k]) begin
    for (int w = 0; w <= frames[k].words(); w++) begin
      if (!periphery_was_written(pair[0], periphery_store_addr(buffers[k], w), mark) ||
          !periphery_was_written(pair[1], periphery_store_addr(buffers[k], w), mark)) begin
        fail($sformatf("frame %0d: word %0d of buffer %0d not written", k, w, buffers[k]));
        break;
      end
    end
    if (periphery_reads_at(m, addresses[k]) != 1) begin
      fail($sformatf("frame %0d: payload read %0d times", k, periphery_reads_at(m, addresses[k])));
    end
  end

  // Clean store: two passes find nothing
  periphery_counter(m, CNT_SEC, sec_before);
  periphery_counter(m, CNT_DED, ded_before);
  regs[m].wr(IRQ_STATUS, IRQ_ALL);
  repeat (2 * pass) @(posedge clk);
  periphery_counter(m, CNT_SEC, sec_after);
  periphery_counter(m, CNT_DED, ded_after);
  if (sec_after != sec_before || ded_after != ded_before) begin
    fail($sformatf("scrub of a clean store counted %0d single and %0d double errors", sec_after - sec_before,
                   ded_after - ded_before));
  end
  progress($sformatf("two scrub passes over a clean store: SEC %0d, DED %0d", sec_after, ded_after));

  // Single flips, one per word, corrected and written back
  sec_before = sec_after;
  ded_before = ded_after;
  upsets.delete();
  for (int k = 0; k < arg("single_flips", 8); k++) begin
    int unsigned frame_index = $urandom_range(frames.size() - 1);
    int unsigned addr = periphery_store_addr(buffers[frame_index], $urandom_range(frames[frame_index].words()));
    bit taken = 1'b0;
    foreach (upsets[u]) if (upsets[u].addr == addr) taken = 1'b1;
    if (taken) continue;
    upsets.push_back(periphery_flip(pair[$urandom_range(1)], addr, 1));
    periphery_cover_memory(0, 1, frames[frame_index].exp ? 2 : 1);
  end
  repeat (2 * pass) @(posedge clk);
  periphery_counter(m, CNT_SEC, sec_after);
  periphery_counter(m, CNT_DED, ded_after);
  if (sec_after - sec_before != upsets.size()) begin
    fail($sformatf("%0d single flips in queued frames, SEC moved by %0d", upsets.size(), sec_after - sec_before));
  end
  if (ded_after != ded_before) fail("single flips counted as double errors");
  foreach (upsets[u]) begin
    if (upsets[u].macro.peek(upsets[u].addr) !== upsets[u].original) begin
      fail($sformatf("word %0d not written back by the scrub", upsets[u].addr));
    end
  end
  regs[m].rd(IRQ_STATUS, mark);
  if (mark & IRQ_DOUBLE_ERROR) fail("double_error raised by single flips");
  progress($sformatf("%0d single flips corrected and written back, SEC %0d", upsets.size(), sec_after));

  // Double error in a queued SEQ frame: fetched again from host memory
  begin
    int unsigned target = $urandom_range(seq_frames - 1);
    int unsigned addr = periphery_store_addr(buffers[target], $urandom_range(frames[target].words(), 1));
    periphery_upset_t upset = periphery_flip(pair[$urandom_range(1)], addr, 2);
    periphery_cover_memory(0, 2, 1);
    regs[m].wr(IRQ_STATUS, IRQ_ALL);
    ded_before = ded_after;
    periphery_wait_irq(m, IRQ_DOUBLE_ERROR, 2 * pass, seen);
    if (!seen) fail("double error in a queued SEQ frame raised no double_error");
    repeat (pass) @(posedge clk);
    periphery_counter(m, CNT_DED, ded_after);
    if (ded_after != ded_before + 1) fail($sformatf("DED moved by %0d on one double error", ded_after - ded_before));
    if (periphery_reads_at(m, addresses[target], upset.cycle) != 1) begin
      fail($sformatf("SEQ frame with a double error read %0d times from host memory", periphery_reads_at(m, addresses[target], upset.cycle)));
    end
    foreach (frames[k]) begin
      if (k != target && periphery_reads_at(m, addresses[k], upset.cycle) != 0) fail($sformatf("frame %0d read again", k));
    end
    if (upset.macro.peek(addr) !== upset.original) fail("word with the double error not restored by fetching again");
    progress("double error in a queued SEQ frame: fetched again and restored");
  end

  // Double error in a queued EXP frame: reported once, never fetched again
  begin
    int unsigned target = seq_frames + $urandom_range(exp_frames - 1);
    int unsigned addr = periphery_store_addr(buffers[target], $urandom_range(frames[target].words(), 1));
    periphery_upset_t upset = periphery_flip(pair[$urandom_range(1)], addr, 2);
    periphery_cover_memory(0, 2, 2);
    regs[m].wr(IRQ_STATUS, IRQ_ALL);
    ded_before = ded_after;
    periphery_wait_irq(m, IRQ_DOUBLE_ERROR, 2 * pass, seen);
    if (!seen) fail("double error in a queued EXP frame raised no double_error");
    repeat (2 * pass) @(posedge clk);
    periphery_counter(m, CNT_DED, ded_after);
    if (ded_after != ded_before + 1) fail($sformatf("DED moved by %0d on one double error in an EXP frame", ded_after - ded_before));
    if (periphery_reads_at(m, addresses[target], upset.cycle) != 0) fail("EXP frame with a double error fetched again");
    progress("double error in a queued EXP frame: reported once and not fetched again");
  end
  periphery_record(store, 1'b0);

  // clear_counters zeroes the error rows
  regs[m].wr(CMD, CMD_CLEAR_COUNTERS);
  periphery_counter(m, CNT_SEC, sec_after);
  periphery_counter(m, CNT_DED, ded_after);
  if (sec_after != 0 || ded_after != 0) fail($sformatf("SEC %0d and DED %0d after clear_counters", sec_after, ded_after));

  // Decoder codeword buffers of both modems while they hail. The encoder
  // buffers are flip-flops with no name in the transmit chapter, so they
  // are not upset here.
  if (arg("codewords", 1)) begin
    periphery_macro_t decoder[2][$];
    int unsigned flips = arg("codeword_flips", 8);
    int unsigned sequential = arg("sequential_flips", 4);
    int unsigned burst_first = 0;
    int unsigned burst_sec[2];
    int unsigned read_after[2] = '{0, 0};
    int unsigned made[2] = '{0, 0};
    periphery_upset_t cw_upsets[$];
    int unsigned owners[$];
    int unsigned sec_start[2], sec_end[2], ded_start[2], ded_end[2], bad_start[2], bad_end[2];
    logic [31:0] link_status[2] = '{32'h0, 32'h0};

    for (int k = 0; k < 2; k++) begin
      periphery_macros(k, mg_top_probe_pkg::DECODER_CODEWORD_DEPTH, mg_top_probe_pkg::DECODER_CODEWORD_WIDTH,
                       mg_top_probe_pkg::DECODER_CODEWORDS, decoder[k]);
      if (decoder[k].size() == 0) begin
        fail($sformatf("%s: no decoder codeword buffer macros found", modem_name[k]));
        periphery_pass();
      end
      periphery_counter(k, CNT_SEC, sec_start[k]);
      periphery_counter(k, CNT_DED, ded_start[k]);
      periphery_counter(k, CNT_BLK_UNCORRECTABLE, bad_start[k]);
      periphery_record(decoder[k], 1'b1);
    end
    progress($sformatf("decoder codeword buffers: %0d macros each, hailing on", decoder[0].size()));
    for (int k = 0; k < 2; k++) begin
      regs[k].wr(CFG_MODE, setup[k].mode());
      regs[k].wr(CMD, CMD_CONNECT);
    end

    // Flip a word written and not yet read again, in whichever decoder has
    // one. The first flips go one at a time, the rest without waiting, so
    // several are read in one block.
    for (int k = 0; k < flips; k++) begin
      longint unsigned start = cycle;
      bit done = 1'b0;
      if (k == sequential) begin
        burst_first = cw_upsets.size();
        for (int j = 0; j < 2; j++) periphery_counter(j, CNT_SEC, burst_sec[j]);
      end
      while (!done && cycle - start < 400_000) begin
        int unsigned first = $urandom_range(1);
        repeat ($urandom_range(3000, 300)) @(posedge clk);
        for (int k = 0; k < 2; k++) begin
          logic [31:0] value;
          regs[k].rd(STATUS, value);
          if (value[23:0] != link_status[k][23:0]) begin
            note($sformatf("%s STATUS 0x%08h: state %0d, acquisition %0d", modem_name[k], value, status_state(value), status_acq(value)));
          end
          link_status[k] = value;
        end
        @(negedge clk);
        for (int j = 0; j < 2 && !done; j++) begin
          int unsigned victim = (first + j) % 2;
          int unsigned order[$];
          foreach (decoder[victim][i]) order.push_back(i);
          order.shuffle();
          foreach (order[n]) begin
            periphery_macro_t macro = decoder[victim][order[n]];
            int last[int unsigned];
            int unsigned candidates[$];
            periphery_last_access(macro, last);

            // One flip per word of a codeword buffer between two writes of it,
            // because the tiles of one word share its SECDED groups
            foreach (last[addr]) begin
              bit taken = 1'b0;
              foreach (cw_upsets[u]) begin
                if (periphery_word_of(cw_upsets[u].macro.path) == periphery_word_of(macro.path) &&
                    cw_upsets[u].addr == addr &&
                    periphery_next_access(cw_upsets[u].macro, addr, cw_upsets[u].cycle) != 1) taken = 1'b1;
              end
              if (last[addr] == 1 && !taken) candidates.push_back(addr);
            end
            if (candidates.size() > 0) begin
              cw_upsets.push_back(periphery_flip(macro, candidates[$urandom_range(candidates.size() - 1)], 1,
                                                 periphery_used_bits(macro)));
              owners.push_back(victim);
              made[victim]++;
              done = 1'b1;
              break;
            end
          end
        end
      end
      if (!done) fail("no written decoder codeword word to flip in 400,000 clocks");

      // Wait for the word to be read or written again, and count the
      // correction of this flip alone
      if (done && k < sequential) begin
        periphery_upset_t upset = cw_upsets[$];
        int unsigned victim = owners[$];
        int unsigned sec_now;
        int next = 0;
        longint unsigned wait_start = cycle;
        while (next == 0 && cycle - wait_start < 400_000) begin
          repeat (50) @(posedge clk);
          next = periphery_next_access(upset.macro, upset.addr, upset.cycle);
        end
        repeat (20) @(posedge clk);
        periphery_counter(victim, CNT_SEC, sec_now);
        note($sformatf("%s: flip of word %0d bit %0d (%s), next access %s, SEC moved by %0d", modem_name[victim],
                       upset.addr, upset.bit_index, periphery_tile(upset.macro.path),
                       next < 0 ? "read" : next > 0 ? "write" : "none", sec_now - sec_start[victim]));
        if (next < 0 && sec_now == sec_start[victim]) begin
          fail($sformatf("%s: single flip in decoder codeword word %0d read and not counted in SEC", modem_name[victim], upset.addr));
        end
        sec_start[victim] = sec_now;
      end
    end
    repeat (20_000) @(posedge clk);

    // Several flips read in one block count once each
    begin
      int unsigned burst_read[2] = '{0, 0};
      for (int u = burst_first; u < cw_upsets.size(); u++) begin
        if (periphery_next_access(cw_upsets[u].macro, cw_upsets[u].addr, cw_upsets[u].cycle) < 0) burst_read[owners[u]]++;
        note($sformatf("%s: flip of word %0d bit %0d (%s) without waiting", modem_name[owners[u]], cw_upsets[u].addr,
                       cw_upsets[u].bit_index, periphery_tile(cw_upsets[u].macro.path)));
      end
      for (int j = 0; j < 2; j++) begin
        int unsigned sec_now;
        periphery_counter(j, CNT_SEC, sec_now);
        if (sec_now - burst_sec[j] != burst_read[j]) begin
          fail($sformatf("%s: %0d single flips in decoder codeword words read close together, SEC moved by %0d",
                         modem_name[j], burst_read[j], sec_now - burst_sec[j]));
        end
      end
    end
    foreach (cw_upsets[u]) begin
      int next = periphery_next_access(cw_upsets[u].macro, cw_upsets[u].addr, cw_upsets[u].cycle);
      if (next < 0) read_after[owners[u]]++;
      if (next < 0) periphery_cover_memory(1, 1, 0);
    end
    for (int k = 0; k < 2; k++) begin
      periphery_counter(k, CNT_SEC, sec_end[k]);
      periphery_counter(k, CNT_DED, ded_end[k]);
      periphery_counter(k, CNT_BLK_UNCORRECTABLE, bad_end[k]);
      progress($sformatf("%s: %0d decoder codeword flips, %0d read before being overwritten, SEC %0d, %0d uncorrectable blocks meanwhile",
                                   modem_name[k], made[k], read_after[k], sec_end[k], bad_end[k] - bad_start[k]));
      if (ded_end[k] != ded_start[k]) begin
        fail($sformatf("%s: single flips in codeword buffers moved DED by %0d", modem_name[k], ded_end[k] - ded_start[k]));
      end
      periphery_record(decoder[k], 1'b0);
    end
    if (read_after[0] + read_after[1] == 0) fail("no flipped codeword word was read, so correction went untested");
  end
  periphery_watch_reads = 1'b0;
  periphery_pass();
endtask

// ---------------------------------------------------------------------------
// DMA read errors and refused descriptors
// ---------------------------------------------------------------------------

task automatic periphery_fetch_error_test();
  int unsigned m = $urandom_range(1);
  mg_top_frame frames[$];
  longint unsigned addresses[$];
  longint unsigned stopped_at;
  logic [31:0] value;
  bit seen;

  progress("DMA fetch errors with the link off");
  modem_setup();
  periphery_watch_reads = 1'b1;

  // A reset per case, because with no session the fetch holds three frames at most
  for (int error = 1; error <= 4; error++) begin
    mg_top_ring ring = error % 2 ? host[m].seq_ring : host[m].exp_ring;
    int unsigned count = error == 1 ? 3 : 1;
    int unsigned bad = error == 1 ? 1 : 0;
    longint unsigned restart;
    reset_both(10);
    host[m].forget();
    memory[m].clear_errors();
    periphery_quiet_start(m, 0);
    periphery_wait_buffers(m);
    frames.delete();
    addresses.delete();
    regs[m].wr(IRQ_STATUS, IRQ_ALL);
    for (int k = 0; k < count; k++) begin
      mg_top_frame frame = new(ring == host[m].exp_ring, m, $urandom_range(300, 16));
      longint unsigned buffer;
      periphery_post(m, ring, frame, k == bad ? error : 0, buffer);
      frames.push_back(frame);
      addresses.push_back(buffer);
    end

    // Stop with the cause of the interface document
    stopped_at = cycle;
    do begin
      repeat (50) @(posedge clk);
      regs[m].rd(ring.regs + RING_CTRL, value);
    end while (!(value & RING_STOPPED) && cycle - stopped_at < 200_000);
    if (!(value & RING_STOPPED)) begin
      fail($sformatf("%s did not stop on error %0d", ring.name, error));
      continue;
    end
    if (ring_cause(value) != (error == 2 ? 1 : error)) begin
      fail($sformatf("%s stopped with cause %0d on error %0d", ring.name, ring_cause(value), error));
    end
    cover_ring_cause = ring_cause(value);
    cover_ring = ring == host[m].seq_ring ? 0 : 1;
    ring_cover.sample();
    regs[m].rd(IRQ_STATUS, value);
    if (!(value & IRQ_DMA_ERROR)) fail($sformatf("no dma_error for %s stopping with cause %0d", ring.name, error));
    repeat (2000) @(posedge clk);
    stopped_at = cycle;
    if (error != 1 && periphery_reads_at(m, addresses[bad]) != 0) fail($sformatf("payload read behind a refused descriptor (cause %0d)", error));

    // Repair and enable again: the failed descriptor comes first
    memory[m].clear_errors();
    if (error == 3 || error == 4) host[m].write_desc(ring, (ring.head + ring.size() - 1) % ring.size(), addresses[bad], DESC_OWN | frames[bad].length());
    regs[m].wr(ring.regs + RING_CTRL, 0);
    regs[m].wr(ring.regs + RING_CTRL, RING_ENABLE);
    regs[m].rd(ring.regs + RING_CTRL, value);
    if (value & (RING_STOPPED | (32'h7 << 9))) fail($sformatf("%s CTRL 0x%08h after enabling again", ring.name, value));
    restart = cycle;
    repeat (20000) @(posedge clk);
    foreach (frames[k]) begin
      int unsigned earlier = periphery_reads_at(m, addresses[k]) - periphery_reads_at(m, addresses[k], stopped_at);
      int unsigned later = periphery_reads_at(m, addresses[k], restart);
      if (k < bad && later != 0) fail($sformatf("frame %0d ahead of the failed one fetched again", k));
      if (k >= bad && later != 1) begin
        string seen_reads = "";
        for (int i = 0; i < periphery_reads[m].size(); i++) begin
          if (periphery_reads[m][i].cycle > stopped_at) seen_reads = {seen_reads, $sformatf(" %0d:%0h@%0d", periphery_reads[m][i].id, periphery_reads[m][i].addr, periphery_reads[m][i].cycle)};
        end
        fail($sformatf("frame %0d read %0d times after the ring was enabled again at %0d (descriptor 0x%0h, payload 0x%0h; reads since the stop:%s)",
                       k, later, restart, ring.desc((ring.head + ring.size() - count + k) % ring.size()), addresses[k], seen_reads));
      end
      if (k < bad && earlier != 1) fail($sformatf("frame %0d ahead of the failed one read %0d times", k, earlier));
    end
    progress($sformatf("%s: %s stopped it at the failed descriptor, enabling fetched it again", ring.name,
                                 error == 1 ? "a payload read error" : error == 2 ? "a descriptor read error" :
                                 error == 3 ? "a descriptor not owned" : "a length over 2,040 bytes"));
  end
  periphery_watch_reads = 1'b0;
  periphery_pass();
endtask

// ---------------------------------------------------------------------------
// Resets
// ---------------------------------------------------------------------------

// Reset one modem; every port stays quiet until the internal release, and
// the register port takes a read and a write offered for the third rising
// edge after rst_ni rises
task automatic periphery_reset_one(int unsigned m);
  virtual mg_top_axil_if vif = axil_vif[m];
  logic [31:0] pattern = $urandom;
  logic [31:0] value;

  #(PERIOD * real'($urandom_range(9, 1)) / 10.0);
  rst_n[m] = 1'b0;
  regs[m].drive_idle();
  @(posedge clk);
  periphery_quiet[m] = 1'b1;
  repeat ($urandom_range(40, 3)) @(posedge clk);
  #(PERIOD / 3);
  rst_n[m] = 1'b1;
  @(posedge clk);
  @(posedge clk);
  vif.arvalid <= 1'b1;
  vif.araddr <= ID;
  vif.awvalid <= 1'b1;
  vif.awaddr <= CFG_ADDR;
  vif.wvalid <= 1'b1;
  vif.wdata <= pattern;
  vif.wstrb <= 4'hF;
  vif.rready <= 1'b1;
  vif.bready <= 1'b1;
  @(posedge clk);
  if (vif.arready !== 1'b1 || vif.awready !== 1'b1 || vif.wready !== 1'b1) begin
    fail($sformatf("%s: access at the third edge after reset not taken (AR %b AW %b W %b)", modem_name[m],
                   vif.arready, vif.awready, vif.wready));
  end
  fork
    begin
      while (vif.arready !== 1'b1) @(posedge clk);
      vif.arvalid <= 1'b0;
      do @(posedge clk); while (vif.rvalid !== 1'b1);
      if (vif.rdata !== ID_VALUE) fail($sformatf("%s: ID 0x%08h in the first read after reset", modem_name[m], vif.rdata));
      vif.rready <= 1'b0;
    end
    begin
      bit aw_done = vif.awready === 1'b1;
      bit w_done = vif.wready === 1'b1;
      while (!(aw_done && w_done)) begin
        if (aw_done) vif.awvalid <= 1'b0;
        if (w_done) vif.wvalid <= 1'b0;
        @(posedge clk);
        aw_done |= vif.awready === 1'b1;
        w_done |= vif.wready === 1'b1;
      end
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      do @(posedge clk); while (vif.bvalid !== 1'b1);
      vif.bready <= 1'b0;
    end
  join
  regs[m].drive_idle();
  @(posedge clk);
  regs[m].rd(CFG_ADDR, value);
  if (value !== pattern) fail($sformatf("%s: CFG_ADDR reads 0x%08h after the first write 0x%08h", modem_name[m], value, pattern));
  regs[m].rd(CFG_MODE, value);
  if (value !== 0) fail($sformatf("%s: CFG_MODE 0x%08h after reset", modem_name[m], value));
endtask

// Each modem reset alone while its DMA fetches; the other carries on
task automatic periphery_reset_ports_test();
  progress("each modem reset alone with its DMA busy");
  modem_setup();
  reset_both(10);
  for (int m = 0; m < 2; m++) begin
    host[m].start();
  end
  periphery_wait_buffers(0);
  periphery_watch_reads = 1'b1;

  for (int round = 0; round < 2; round++) begin
    int unsigned m = round == 0 ? $urandom_range(1) : 1 - cover_reset_modem;
    int unsigned other = 1 - m;
    logic [31:0] other_addr;
    logic [31:0] value;
    longint unsigned start;
    int unsigned fetched = 0;
    mg_top_frame posted[$];
    longint unsigned buffers[$];

    regs[other].rd(CFG_ADDR, other_addr);
    for (int k = 0; k < 3; k++) begin
      mg_top_frame frame = new(1'b0, m, $urandom_range(2000, 200));
      longint unsigned buffer;
      periphery_post(m, host[m].seq_ring, frame, 0, buffer);
      posted.push_back(frame);
      buffers.push_back(buffer);
    end
    repeat ($urandom_range(400, 40)) @(posedge clk);
    cover_reset_modem = m;
    cover_reset_busy = periphery_reads[m].size() > 0 && cycle - periphery_reads[m][$].cycle < 400;
    reset_cover.sample();
    progress($sformatf("resetting %s", modem_name[m]));
    periphery_reset_one(m);
    host[m].forget();

    // The other modem kept its registers and its frame store
    regs[other].rd(CFG_ADDR, value);
    if (value !== other_addr) fail($sformatf("%s: CFG_ADDR changed by the reset of %s", modem_name[other], modem_name[m]));
    regs[other].rd(STATUS, value);
    if (!(value & STATUS_BUF_READY)) fail($sformatf("%s: frame store not ready after the reset of %s", modem_name[other], modem_name[m]));

    // Program again, wait for the store, and fetch the frames anew
    start = cycle;
    host[m].start();
    periphery_wait_buffers(m);
    if (cycle - start > 2048 + 600) note($sformatf("%s: frame store ready %0d clocks after programming started", modem_name[m], cycle - start));
    host[m].feed(host[m].seq_ring, host[m].seq_pending);
    repeat (30000) @(posedge clk);
    foreach (host[m].seq_ring.buffers[slot]) begin
      if (periphery_reads_at(m, host[m].seq_ring.buffers[slot], start) > 0) fetched++;
    end
    if (fetched != host[m].seq_ring.handed) begin
      fail($sformatf("%s: %0d of %0d frames fetched after the reset", modem_name[m], fetched, host[m].seq_ring.handed));
      foreach (host[m].seq_ring.buffers[slot]) begin
        note($sformatf("slot %0d payload 0x%0h, %0d bytes, read %0d times", slot, host[m].seq_ring.buffers[slot],
                       host[m].seq_ring.frames[slot].length(), periphery_reads_at(m, host[m].seq_ring.buffers[slot], start)));
      end
    end
    progress($sformatf("%s: reset alone, first access checked, %0d frames fetched again", modem_name[m], fetched));
  end
  periphery_watch_reads = 1'b0;
  periphery_pass();
endtask

// Each modem reset in mid-traffic of a session, then a new session that
// delivers everything once
task automatic periphery_reset_each_test();
  int unsigned frames = arg("frames", 8);
  int unsigned values[2][NUM_COUNTERS];
  modem_setup();
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;

  // The caller must hail again when the responder's reset ends its session
  setup[0].auto_rehail = 1'b1;
  bring_up();
  counters_exact = 1'b0;

  // Each reset clears that modem's counters, so rows of the two sides are not
  // compared, except the PLCW rows against the ports
  counters_restarted = 1'b1;
  traffic = 1'b1;

  for (int round = 0; round < 2; round++) begin
    int unsigned victim = round == 0 ? $urandom_range(1) : 1 - cover_reset_modem;
    int unsigned other = 1 - victim;
    int unsigned ups_before = host[other].session_ups;
    int unsigned victim_ups = host[victim].session_ups;
    int unsigned acked_before = board.streams[0][0].acked + board.streams[1][0].acked;
    longint unsigned start;
    queue_traffic(frames, arg("exp_frames", 2));
    while (board.streams[0][0].acked + board.streams[1][0].acked < acked_before + frames / 2) begin
      @(posedge clk);
      if (!traffic) return;
    end
    progress($sformatf("resetting %s with %0d frames open", modem_name[victim], board.open_count()));
    host[victim].halt();
    cover_reset_modem = victim;
    cover_reset_busy = 1'b1;
    reset_cover.sample();
    periphery_reset_one(victim);
    host[victim].forget();
    host[victim].start();
    fork
      host[victim].run();
    join_none
    start = cycle;
    while (!(host[victim].session_ups > victim_ups && host[other].session_ups > ups_before &&
             (host[victim].status & STATUS_COMMITTED) && (host[other].status & STATUS_COMMITTED))) begin
      @(posedge clk);
      if (cycle - start > arg("session_limit", 40_000_000)) stall("no new session after the reset");
    end
    progress($sformatf("new session %0d clocks after the reset of %s", cycle - start, modem_name[victim]));
    wait_idle(arg("phase_limit", 100_000_000));
  end
  traffic = 1'b0;
  halt_hosts();
  for (int m = 0; m < 2; m++) host[m].read_counters(values[m]);
  check_plcw_rows(values, "both resets");
  modem_finish(1'b0);
endtask

// ---------------------------------------------------------------------------
// PLCWs and SEQ frames at the ports of each modem
// ---------------------------------------------------------------------------

typedef struct {
  longint unsigned cycle;
  logic [31:0] word;
} periphery_plcw_t;

// PLCW rows in counter order
localparam int unsigned PLCW_TX_ROW = 9;
localparam int unsigned PLCW_RX_ROW = 10;

// Clocks from a PLCW at the port to the counter, through the registered
// events of mg_arq and mg_host
localparam int unsigned PLCW_TX_LATENCY = 2;
localparam int unsigned PLCW_RX_LATENCY = 3;

periphery_plcw_t plcw_sent[2][$];
periphery_plcw_t plcw_heard[2][$];
longint unsigned counters_cleared_at[2];
longint unsigned plcw_row_read_at[2][2];
bit frame_is_seq[2][$];
int unsigned seq_starts[2];

logic plcw_taken_now[2];
logic [31:0] plcw_word_now[2];
logic rx_cw_now[2];
logic [31:0] rx_cw_word_now[2];
logic session_active_now[2];
logic [3:0] session_now[2];
logic counters_clear_now[2];
logic counters_read_now[2];
logic [7:0] counters_index_now[2];
logic frame_req_now[2];
logic frame_seq_now[2];
logic block_start_now[2];
logic frame_block_now[2];

always_comb begin
  plcw_taken_now[0] = g_modem[0].u_modem.plcw_valid && g_modem[0].u_modem.plcw_ready;
  plcw_taken_now[1] = g_modem[1].u_modem.plcw_valid && g_modem[1].u_modem.plcw_ready;
  plcw_word_now[0] = g_modem[0].u_modem.plcw;
  plcw_word_now[1] = g_modem[1].u_modem.plcw;
  rx_cw_now[0] = g_modem[0].u_modem.rx_cw_valid;
  rx_cw_now[1] = g_modem[1].u_modem.rx_cw_valid;
  rx_cw_word_now[0] = g_modem[0].u_modem.rx_cw;
  rx_cw_word_now[1] = g_modem[1].u_modem.rx_cw;
  session_active_now[0] = g_modem[0].u_modem.session.active;
  session_active_now[1] = g_modem[1].u_modem.session.active;
  session_now[0] = g_modem[0].u_modem.session.session;
  session_now[1] = g_modem[1].u_modem.session.session;
  counters_clear_now[0] = g_modem[0].u_modem.u_host.u_counters.clear_i;
  counters_clear_now[1] = g_modem[1].u_modem.u_host.u_counters.clear_i;
  counters_read_now[0] = g_modem[0].u_modem.u_host.u_counters.rd_valid_i;
  counters_read_now[1] = g_modem[1].u_modem.u_host.u_counters.rd_valid_i;
  counters_index_now[0] = 8'(g_modem[0].u_modem.u_host.u_counters.rd_index_i);
  counters_index_now[1] = 8'(g_modem[1].u_modem.u_host.u_counters.rd_index_i);
  frame_req_now[0] = g_modem[0].u_modem.frame_req_valid && g_modem[0].u_modem.frame_req_ready;
  frame_req_now[1] = g_modem[1].u_modem.frame_req_valid && g_modem[1].u_modem.frame_req_ready;
  frame_seq_now[0] = g_modem[0].u_modem.frame_req.ftype == mg_pkg::FRAME_SEQ;
  frame_seq_now[1] = g_modem[1].u_modem.frame_req.ftype == mg_pkg::FRAME_SEQ;
  block_start_now[0] = g_modem[0].u_modem.tx_evt.blk_start;
  block_start_now[1] = g_modem[1].u_modem.tx_evt.blk_start;
  frame_block_now[0] = g_modem[0].u_modem.u_tx.u_framer.hdr_q.btype == mg_pkg::BLK_FRAME_START;
  frame_block_now[1] = g_modem[1].u_modem.u_tx.u_framer.hdr_q.btype == mg_pkg::BLK_FRAME_START;
end

// Frames leave mg_cs in the order they were requested, so the first blocks of
// frames on air pop the requests in order
always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (rst_n[m] !== 1'b1) begin
      frame_is_seq[m].delete();
      counters_cleared_at[m] = cycle;
      continue;
    end
    if (plcw_taken_now[m] === 1'b1) plcw_sent[m].push_back('{cycle, plcw_word_now[m]});
    if (rx_cw_now[m] === 1'b1 && rx_cw_word_now[m][31:28] == mg_pkg::CW_PLCW && session_active_now[m] === 1'b1
        && rx_cw_word_now[m][27:24] == session_now[m]) begin
      plcw_heard[m].push_back('{cycle, rx_cw_word_now[m]});
    end
    if (counters_clear_now[m] === 1'b1) counters_cleared_at[m] = cycle;
    if (counters_read_now[m] === 1'b1 && counters_index_now[m] == PLCW_TX_ROW) plcw_row_read_at[m][0] = cycle;
    if (counters_read_now[m] === 1'b1 && counters_index_now[m] == PLCW_RX_ROW) plcw_row_read_at[m][1] = cycle;
    if (frame_req_now[m] === 1'b1) frame_is_seq[m].push_back(frame_seq_now[m] === 1'b1);
    if (block_start_now[m] === 1'b1 && frame_block_now[m] === 1'b1 && frame_is_seq[m].size() > 0) begin
      if (frame_is_seq[m].pop_front()) seq_starts[m]++;
    end
  end
end

function automatic bit plcw_counted(longint unsigned at, int unsigned latency, longint unsigned cleared,
                                    longint unsigned read);
  return at + latency > cleared && at + latency < read;
endfunction

// PLCW rows of both modems against the words at their ports. Each row must
// equal the words seen between its clear and its read. Every PLCW heard must
// be one the peer sent, in order, and none may be heard twice. The rows of
// the two sides differ by the PLCWs on air at the clears and the reads.
function automatic void check_plcw_rows(int unsigned values[2][NUM_COUNTERS], string when);
  for (int m = 0; m < 2; m++) begin
    int unsigned p = 1 - m;
    int unsigned sent = 0;
    int unsigned heard = 0;
    int unsigned before_clear = 0;
    int unsigned unheard = 0;
    int unsigned next = 0;
    bit matched[$];

    foreach (plcw_sent[m][i]) begin
      if (plcw_counted(plcw_sent[m][i].cycle, PLCW_TX_LATENCY, counters_cleared_at[m], plcw_row_read_at[m][0])) sent++;
    end
    if (values[m][PLCW_TX_ROW] != sent) begin
      fail($sformatf("%s: PLCW Tx %0d after %s, %0d PLCWs taken for control blocks", modem_name[m],
                     values[m][PLCW_TX_ROW], when, sent));
    end

    foreach (plcw_sent[m][i]) matched.push_back(1'b0);
    foreach (plcw_heard[p][i]) begin
      bit counted = plcw_counted(plcw_heard[p][i].cycle, PLCW_RX_LATENCY, counters_cleared_at[p], plcw_row_read_at[p][1]);
      bit found = 1'b0;
      if (counted) heard++;
      while (next < plcw_sent[m].size() && plcw_sent[m][next].cycle < plcw_heard[p][i].cycle) begin
        if (plcw_sent[m][next].word == plcw_heard[p][i].word) begin
          found = 1'b1;
          matched[next] = 1'b1;
          if (counted && !plcw_counted(plcw_sent[m][next].cycle, PLCW_TX_LATENCY, counters_cleared_at[m],
                                       plcw_row_read_at[m][0])) begin
            before_clear++;
          end
          next++;
          break;
        end
        next++;
      end
      if (!found) begin
        fail($sformatf("%s: PLCW 0x%08h heard at clock %0d, not sent by %s since its previous one", modem_name[p],
                       plcw_heard[p][i].word, plcw_heard[p][i].cycle, modem_name[m]));
      end
    end
    if (values[p][PLCW_RX_ROW] != heard) begin
      fail($sformatf("%s: PLCW Rx %0d after %s, %0d PLCWs of the session heard", modem_name[p],
                     values[p][PLCW_RX_ROW], when, heard));
    end
    foreach (plcw_sent[m][i]) begin
      if (!matched[i] && plcw_counted(plcw_sent[m][i].cycle, PLCW_TX_LATENCY, counters_cleared_at[m],
                                      plcw_row_read_at[m][0])) begin
        unheard++;
      end
    end
    progress($sformatf("%s PLCW Tx %0d, %s PLCW Rx %0d (%s): %0d heard from before the clear, %0d lost or still on air",
                       modem_name[m], values[m][PLCW_TX_ROW], modem_name[p], values[p][PLCW_RX_ROW], when,
                       before_clear, unheard));
  end
endfunction

// Dropouts aimed at SEQ frames. Each waits for the first block of a SEQ frame
// to start on air from either modem, after skipping up to one, and cuts that
// signal for the length drawn.
task automatic aimed_dropouts(int unsigned count, int unsigned min_samples, int unsigned max_samples,
                              longint unsigned limit);
  for (int i = 0; i < count && traffic; i++) begin
    int unsigned length = $urandom_range(max_samples, min_samples);
    int unsigned skip = $urandom_range(1);
    int unsigned seen[2] = '{seq_starts[0], seq_starts[1]};
    longint unsigned start = cycle;
    int m = -1;
    while (m < 0) begin
      @(posedge clk);
      if (!traffic) return;
      if (cycle - start > limit) stall("no SEQ frame went on air for an aimed dropout");
      for (int k = 0; k < 2; k++) begin
        if (m < 0 && seq_starts[k] > seen[k] + skip) m = k;
      end
    end
    channel[m].drop_now(length);
    note($sformatf("dropout of %0d samples from %s, aimed at the first block of a SEQ frame", length, modem_name[m]));
  end
endtask

// ---------------------------------------------------------------------------
// Counters and snapshot in a session
// ---------------------------------------------------------------------------

task automatic periphery_counters_test();
  int unsigned values[2][NUM_COUNTERS];
  int unsigned seq_posted[2];
  modem_setup();
  setup[0].code_rate = arg("rate", RATE_1_2);
  setup[1].code_rate = setup[0].code_rate;
  bring_up();
  progress("session up, clearing the counters");

  // Clear, then the frame rows read zero
  halt_hosts();
  for (int m = 0; m < 2; m++) begin
    regs[m].wr(CMD, CMD_CLEAR_COUNTERS);
    host[m].read_counters(values[m]);
    for (int k = 0; k < 9; k++) begin
      if (values[m][k] != 0) fail($sformatf("%s: %s reads %0d after clear_counters with no frames", modem_name[m], COUNTER_NAMES[k], values[m][k]));
    end
    seq_posted[m] = board.streams[m][0].sent.size();
  end
  start_hosts();

  // Clean phase: every row exact
  traffic = 1'b1;
  queue_traffic(arg("frames", 6), arg("exp_frames", 2));
  for (int m = 0; m < 2; m++) begin
    repeat (arg("snapshot_wait", 200_000)) @(posedge clk);
    periphery_snapshot(m, real'(SYM_RATE_MAX_HZ) / real'(session_div), arg("mod", MOD_QPSK) != MOD_BPSK);
  end
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  halt_hosts();
  for (int m = 0; m < 2; m++) host[m].read_counters(values[m]);
  for (int m = 0; m < 2; m++) begin
    int unsigned p = 1 - m;
    int unsigned seq_new = board.streams[m][0].sent.size() - seq_posted[m];
    if (values[m][1] != seq_new) fail($sformatf("%s: SEQ Tx %0d, %0d SEQ frames posted and acknowledged", modem_name[m], values[m][1], seq_new));
    if (values[m][0] != board.streams[m][1].sent_ok) fail($sformatf("%s: EXP Tx %0d, %0d reported sent", modem_name[m], values[m][0], board.streams[m][1].sent_ok));
    if (values[m][3] != values[m][0] + values[m][1] + values[m][2]) fail($sformatf("%s: Total Tx is not the sum of its rows", modem_name[m]));
    if (values[p][5] != board.streams[m][0].delivered) fail($sformatf("%s: SEQ Rx-ok %0d, host received %0d", modem_name[p], values[p][5], board.streams[m][0].delivered));
    if (values[p][4] != board.streams[m][1].delivered) fail($sformatf("%s: EXP Rx-ok %0d, host received %0d", modem_name[p], values[p][4], board.streams[m][1].delivered));
    if (values[p][6] + values[p][7] > values[m][2] + values[m][1]) fail($sformatf("%s: gaps and repeats above the frames sent", modem_name[p]));
    if (values[p][8] != values[p][4] + values[p][5] + values[p][6] + values[p][7]) begin
      fail($sformatf("%s: Total Rx %0d is not EXP Rx-ok + SEQ Rx-ok + Gap + Rep = %0d", modem_name[p], values[p][8],
                     values[p][4] + values[p][5] + values[p][6] + values[p][7]));
    end
    if (values[p][8] > values[m][3]) fail($sformatf("%s: Total Rx %0d above the peer's Total Tx %0d", modem_name[p], values[p][8], values[m][3]));
    if (values[m][9] == 0) fail($sformatf("%s: no PLCW sent while frames were acknowledged", modem_name[m]));
    for (int k = 21; k <= 23; k++) if (values[m][k] != 0) fail($sformatf("%s: %s %0d with no upset", modem_name[m], COUNTER_NAMES[k], values[m][k]));
    if (values[m][27] != 0) fail($sformatf("%s: Parity %0d with no upset", modem_name[m], values[m][27]));
  end
  check_plcw_rows(values, "the clean phase");
  progress("counter rows match the scoreboard after the clean phase");
  start_hosts();

  // Dropouts aimed at SEQ frames, so go-backs and retransmissions are counted
  traffic = 1'b1;
  queue_traffic(arg("frames", 6), arg("exp_frames", 2));
  fork
    aimed_dropouts(arg("drops", 2), arg("drop_min", 1500), arg("drop_max", 4000), arg("drop_limit", 4_000_000));
  join_none
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  check_code_rate(setup[0].code_rate);
  halt_hosts();
  for (int m = 0; m < 2; m++) host[m].read_counters(values[m]);
  check_plcw_rows(values, "the dropouts");
  counters_cleared = 1'b1;
  modem_finish(arg("drops", 2) > 0);
endtask

// Snapshot while one modem hails the other, no session needed
task automatic periphery_snapshot_test();
  bit seen;
  progress("snapshot while the caller hails");
  modem_setup();
  reset_both(10);
  for (int m = 0; m < 2; m++) host[m].start();
  periphery_wait_status(1, STATUS_TRK_LOCK, arg("lock_limit", 3_000_000), seen);
  if (!seen) fail("B never locked to the hails of A");
  periphery_snapshot(1, real'(SYM_RATE_MAX_HZ) / real'(hail_div), 1'b0);

  // Hails are control blocks, so no frame row moves without a session
  for (int m = 0; m < 2; m++) begin
    int unsigned values[NUM_COUNTERS];
    host[m].read_counters(values);
    for (int k = 0; k < NUM_SCENARIO_ROWS; k++) begin
      if (values[k] != 0) fail($sformatf("%s: %s reads %0d with no session", modem_name[m], COUNTER_NAMES[k], values[k]));
    end
  end
  print_counters(host[0], host[1]);
  periphery_pass();
endtask

// ---------------------------------------------------------------------------
// Shadowed configuration applied at frame boundaries
// ---------------------------------------------------------------------------

task automatic periphery_shadow_apply_test();
  mg_top_probe_pkg::cfg_handle cfg[1];
  logic [31:0] gain;
  logic [31:0] value;
  longint unsigned first_apply, second_apply, airtime;
  int unsigned symbols_per_frame;
  mg_top_frame frame;
  modem_setup();
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;
  bring_up();
  cfg[0] = mg_top_probe_pkg::find_cfg(periphery_modem(0));
  if (cfg[0] == null) $fatal(1, "no configuration probe in modem A");
  halt_hosts();
  regs[0].rd(16'(live(CFG_TX1)), gain);

  // No frame in progress: the write applies at once
  regs[0].wr(CFG_TX1, gain - 16);
  repeat (100) @(posedge clk);
  regs[0].rd(16'(live(CFG_TX1)), value);
  if (value !== gain - 16) fail($sformatf("A: CFG_TX1 not applied in a session with no frame on air (live 0x%03h)", value));
  cover_apply_idle = value === gain - 16;
  apply_cover.sample();

  // Two maximum frames back to back; a write made as the first ends waits for the second
  traffic = 1'b1;
  for (int k = 0; k < 2; k++) begin
    frame = new(1'b0, 0, PAYLOAD_BYTES_MAX);
    host[0].queue_seq(frame);
  end
  host[0].feed(host[0].seq_ring, host[0].seq_pending);
  first_apply = cycle;
  while (!cfg[0].frame_active() && cycle - first_apply < 4_000_000) @(posedge clk);
  if (!cfg[0].frame_active()) stall("A never started the first frame");
  while (cfg[0].frame_active() && cycle - first_apply < 8_000_000) @(posedge clk);
  while (!cfg[0].frame_active() && cycle - first_apply < 8_000_000) @(posedge clk);
  if (!cfg[0].frame_active()) stall("A never started the second frame");
  first_apply = cycle;
  regs[0].wr(CFG_TX1, gain + 16);
  do begin
    regs[0].rd(16'(live(CFG_TX1)), value);
  end while (value === gain - 16 && cycle - first_apply < 4_000_000);
  second_apply = cycle;
  symbols_per_frame = 16 * (96 + 1024) / 2 + (96 + 512) / 2;
  airtime = longint'(real'(symbols_per_frame) * real'(CLK_HZ) * real'(session_div) / real'(SYM_RATE_MAX_HZ));
  progress($sformatf("A: applied at %0d and %0d, one frame takes %0d clocks", first_apply, second_apply, airtime));
  if (value !== gain + 16) fail("A: second write never applied");
  else if (second_apply - first_apply < airtime) fail($sformatf("A: write applied %0d clocks after the previous boundary, inside a frame of %0d clocks", second_apply - first_apply, airtime));
  cover_apply_idle = 1'b0;
  cover_apply_held = value === gain + 16 && second_apply - first_apply >= airtime;
  apply_cover.sample();
  regs[0].wr(CFG_TX1, gain);
  start_hosts();
  wait_idle(arg("phase_limit", 40_000_000));
  modem_finish(1'b0);
endtask

// ---------------------------------------------------------------------------
// Upsets under traffic: frame store, double errors and voted registers
// ---------------------------------------------------------------------------

task automatic periphery_errors_test();
  periphery_macro_t store[2][$];
  periphery_upset_t upset;
  int unsigned ded_before[2], ded_after[2], sec_before[2], sec_after[2];
  int unsigned flips = 0;
  longint unsigned mark;
  bit seen;
  modem_setup();
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;
  bring_up();
  counters_exact = 1'b0;
  for (int m = 0; m < 2; m++) begin
    periphery_macros(m, 2048, 39, "", store[m]);
    periphery_counter(m, CNT_DED, ded_before[m]);
    periphery_counter(m, CNT_SEC, sec_before[m]);
  end

  // Single flips in written words while frames flow both ways
  traffic = 1'b1;
  queue_traffic(arg("frames", 8), arg("exp_frames", 2));
  for (int m = 0; m < 2; m++) periphery_record(store[m], 1'b1);
  mark = cycle;
  for (int k = 0; k < arg("single_flips", 10); k++) begin
    int unsigned m = k % 2;
    repeat ($urandom_range(20000, 5000)) @(posedge clk);
    @(negedge clk);
    for (int i = 0; i < store[m].size(); i++) begin
      int last[int unsigned];
      int unsigned candidates[$];
      periphery_last_access(store[m][i], last);
      foreach (last[addr]) if (last[addr] == 1 && addr % 256 != 0) candidates.push_back(addr);
      if (candidates.size() > 0) begin
        void'(periphery_flip(store[m][i], candidates[$urandom_range(candidates.size() - 1)], 1));
        periphery_cover_memory(0, 1, 0);
        flips++;
        break;
      end
    end
    for (int i = 0; i < store[m].size(); i++) store[m][i].accesses.delete();
  end
  wait_idle(arg("phase_limit", 100_000_000));
  for (int m = 0; m < 2; m++) begin
    periphery_counter(m, CNT_SEC, sec_after[m]);
    periphery_counter(m, CNT_DED, ded_after[m]);
    if (ded_after[m] != ded_before[m]) fail($sformatf("%s: single flips counted as double errors", modem_name[m]));
  end
  if (sec_after[0] + sec_after[1] - sec_before[0] - sec_before[1] > flips) fail("SEC counted more single errors than were made");
  progress($sformatf("%0d single flips under traffic, SEC moved by %0d", flips, sec_after[0] + sec_after[1] - sec_before[0] - sec_before[1]));

  // Double error in a frame B has received and not yet delivered
  begin
    bit flipped = 1'b0;
    int unsigned attempts = 0;
    logic [15:0] receive_counters[6] = '{CNT_SEQ_RX_OK, CNT_SEQ_RX_GAP, CNT_SEQ_RX_REP, CNT_CRC_ERROR, CNT_NO_BUFFER, CNT_DED};
    int unsigned receive_before[6], receive_after[6];
    ded_before[1] = ded_after[1];

    // Send three frames again until B accepts them all, because a frame lost on the channel turns the
    // frames behind it into gaps, which are freed, and a flip in a free buffer is ignored
    while (!flipped && attempts < arg("receive_attempts", 5)) begin
      bit clean;
      attempts++;
      halt_hosts();
      traffic = 1'b1;

      // Disable the receive ring so that accepted frames wait in the store
      regs[1].wr(RX_RING + RING_CTRL, 0);
      for (int k = 0; k < 3; k++) host[0].queue_seq(periphery_frame(1'b0, 0, $urandom_range(1500, 400)));
      host[0].feed(host[0].seq_ring, host[0].seq_pending);
      periphery_record(store[1], 1'b1);
      foreach (receive_counters[i]) periphery_counter(1, receive_counters[i], receive_before[i]);
      mark = cycle;
      periphery_scrub_start(1);

      // Wait for the three frames or the first loss. Three frames of 1,500 bytes take about 390,000 clocks
      // uncoded at 25 Msym/s with their control blocks.
      begin
        longint unsigned waited = 0;
        bit settled = 1'b0;
        while (!settled && waited < arg("receive_wait", 600_000)) begin
          repeat (10_000) @(posedge clk);
          waited += 10_000;
          foreach (receive_counters[i]) periphery_counter(1, receive_counters[i], receive_after[i]);
          settled = receive_after[0] - receive_before[0] >= 3;
          for (int i = 1; i < 6; i++) settled |= receive_after[i] != receive_before[i];
        end
      end

      // Check that every frame was accepted and none was dropped
      foreach (receive_counters[i]) periphery_counter(1, receive_counters[i], receive_after[i]);
      progress($sformatf("B: attempt %0d with the receive ring disabled: SEQ ok %0d, gap %0d, repeat %0d, CRC error %0d, no buffer %0d, DED %0d",
                         attempts, receive_after[0] - receive_before[0], receive_after[1] - receive_before[1],
                         receive_after[2] - receive_before[2], receive_after[3] - receive_before[3],
                         receive_after[4] - receive_before[4], receive_after[5] - receive_before[5]));
      clean = receive_after[0] - receive_before[0] == 3;
      for (int i = 1; i < 6; i++) clean &= receive_after[i] == receive_before[i];

      // Flip two bits in the first frame, which B accepted and holds for delivery
      if (clean) begin
        @(negedge clk);
        flipped = periphery_flip_written(store[1], mark, "B", upset);
      end
      if (flipped) begin
        int next_access;
        periphery_cover_memory(0, 2, 4);
        periphery_wait_irq(1, IRQ_DOUBLE_ERROR, periphery_scrub_pass(2000), seen);
        periphery_scrub_report(1, store[1], mark, $sformatf("B, attempt %0d", attempts));
        next_access = periphery_next_access(upset.macro, upset.addr, upset.cycle);
        progress($sformatf("B: first access to the flipped word after the flip: %s",
                           next_access > 0 ? "write" : next_access < 0 ? "read" : "none"));
        if (!seen) fail("B: double error in a frame awaiting delivery raised no double_error");
      end else begin
        periphery_scrub_report(1, store[1], mark, $sformatf("B, attempt %0d", attempts));
        progress("B: not every frame was accepted, so the frames are delivered and sent again");
        periphery_record(store[1], 1'b0);
        regs[1].wr(RX_RING + RING_CTRL, RING_ENABLE);
        start_hosts();
        wait_idle(arg("phase_limit", 100_000_000));
        periphery_counter(1, CNT_DED, ded_before[1]);
      end
    end

    if (!flipped) begin
      fail($sformatf("B: no frame accepted without loss in %0d attempts, so no double error was made", attempts));
    end else begin
      regs[1].wr(RX_RING + RING_CTRL, RING_ENABLE);
      progress($sformatf("B: receive ring enabled at clock %0d", cycle));
      start_hosts();
      wait_idle(arg("phase_limit", 100_000_000));
      periphery_counter(1, CNT_DED, ded_after[1]);
      periphery_record(store[1], 1'b0);

      // The frame already offered for delivery is read by the DMA as well, so
      // its error is found twice
      if (ded_after[1] - ded_before[1] < 1 || ded_after[1] - ded_before[1] > 2) begin
        fail($sformatf("B: DED moved by %0d on one double error", ded_after[1] - ded_before[1]));
      end
      progress("double error in a received frame: dropped, counted and sent again");
    end
  end

  // Double error in a held SEQ frame of A, acknowledgments cut
  begin
    mg_top_frame target = new(1'b0, 0, PAYLOAD_BYTES_MAX - 8);
    ded_before[0] = ded_after[0];
    periphery_record(store[0], 1'b1);
    mark = cycle;
    host[0].queue_seq(target);
    host[0].kick = 1'b1;
    while (target.submit_cycle == 0) @(posedge clk);
    channel[1].cut = 1'b1;
    repeat (arg("hold_wait", 400_000)) @(posedge clk);
    @(negedge clk);
    if (periphery_flip_written(store[0], mark, "A held", upset)) periphery_cover_memory(0, 2, 3);
    periphery_record(store[0], 1'b0);
    repeat (arg("hold_wait", 400_000)) @(posedge clk);
    channel[1].cut = 1'b0;
    wait_idle(arg("phase_limit", 100_000_000));
    periphery_counter(0, CNT_DED, ded_after[0]);
    if (ded_after[0] == ded_before[0]) fail("A: no double error counted in the held frame");
    if (target.delivered != 1) fail($sformatf("%s delivered %0d times", target.describe(), target.delivered));
    cover_held_double = ded_after[0] != ded_before[0] && target.delivered == 1;
    memory_cover.sample();
    cover_held_double = 1'b0;
    progress("double error in a held SEQ frame: fetched again and delivered once");
  end

  // Double error in a queued EXP frame behind a maximum SEQ frame
  begin
    mg_top_frame blocker = new(1'b0, 0, PAYLOAD_BYTES_MAX);
    mg_top_frame target = new(1'b1, 0, 1000);
    halt_hosts();
    host[0].queue_seq(blocker);
    host[0].feed(host[0].seq_ring, host[0].seq_pending);
    repeat (20000) @(posedge clk);
    periphery_record(store[0], 1'b1);
    mark = cycle;
    host[0].queue_exp(target);
    host[0].feed(host[0].exp_ring, host[0].exp_pending);
    repeat (10000) @(posedge clk);
    @(negedge clk);
    if (periphery_flip_written(store[0], mark, "A queued", upset)) periphery_cover_memory(0, 2, 2);
    periphery_record(store[0], 1'b0);
    start_hosts();
    wait_idle(arg("phase_limit", 100_000_000));
    if (target.status != TXS_DROPPED) fail($sformatf("%s completed with status %0d, expected dropped", target.describe(), target.status));
    if (target.delivered != 0) fail($sformatf("%s delivered after a double error", target.describe()));
    progress("double error in a queued EXP frame: dropped and reported");
  end
  modem_finish(1'b0);
endtask

// One copy of a voted register upset at a time, with and without traffic.
// TMR_UPSET must count each upset clock made in its modem, and raise its
// interrupt.
task automatic periphery_voted_test();
  mg_top_probe_pkg::tmr_handle units[2][2][$];
  int unsigned upsets = arg("upsets", 40);
  bit session = arg("session", 0);
  int unsigned made[2] = '{0, 0};
  int unsigned count_before[2];
  int unsigned count_after[2];
  int unsigned polls_before[2];
  modem_setup();
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;
  for (int m = 0; m < 2; m++) begin
    units[m][0] = mg_top_probe_pkg::find_voted(periphery_modem(m), mg_top_probe_pkg::ARQ_UNIT);
    units[m][1] = mg_top_probe_pkg::find_voted(periphery_modem(m), mg_top_probe_pkg::MAC_UNIT);
    if (units[m][0].size() == 0 || units[m][1].size() == 0) begin
      fail($sformatf("%s: %0d voted registers in mg_arq and %0d in mg_mac", modem_name[m], units[m][0].size(), units[m][1].size()));
      periphery_pass();
    end
  end
  progress($sformatf("%0d and %0d voted registers in mg_arq and mg_mac of A", units[0][0].size(), units[0][1].size()));
  if (session) begin
    bring_up();
    counters_exact = 1'b0;
    traffic = 1'b1;
    queue_traffic(arg("frames", 12), arg("exp_frames", 4));
  end else begin
    reset_both(10);
    for (int m = 0; m < 2; m++) host[m].start();
  end

  // Start from a clear interrupt bit and the counter as it stands
  for (int m = 0; m < 2; m++) begin
    regs[m].wr(IRQ_STATUS, IRQ_TMR_UPSET);
    periphery_counter(m, CNT_TMR_UPSET, count_before[m]);
    polls_before[m] = host[m].irq_counts[$clog2(IRQ_TMR_UPSET)];
    if (count_before[m] != 0) begin
      fail($sformatf("%s: TMR_UPSET reads %0d before the first upset", modem_name[m], count_before[m]));
    end
  end

  for (int k = 0; k < upsets; k++) begin
    int unsigned m = $urandom_range(1);
    int unsigned unit = $urandom_range(1);
    mg_top_probe_pkg::tmr_handle register = units[m][unit][$urandom_range(units[m][unit].size() - 1)];
    int unsigned copy = $urandom_range(2);
    int unsigned bit_index = $urandom_range(register.width - 1);
    repeat ($urandom_range(20000, 2000)) @(posedge clk);
    register.upset(copy, bit_index);
    made[m]++;
    cover_voted_unit = unit;
    voted_cover.sample();
    @(negedge clk);
    if (register.copy(0) !== register.copy(1) || register.copy(1) !== register.copy(2) || register.mismatch()) begin
      fail($sformatf("%s: copy %0d of %s not repaired one clock after its upset", modem_name[m], copy, register.path));
    end
  end
  progress($sformatf("%0d upsets outvoted and repaired", upsets));

  // One count for each upset clock, then the interrupt with its mask and
  // clear. In a session the host model services the interrupt and clears the
  // status itself, so there the bit must have been seen in its polls.
  repeat (16) @(posedge clk);
  for (int m = 0; m < 2; m++) begin
    periphery_counter(m, CNT_TMR_UPSET, count_after[m]);
    progress($sformatf("%s: TMR_UPSET moved from %0d to %0d over %0d upset clocks", modem_name[m],
                       count_before[m], count_after[m], made[m]));
    if (count_after[m] - count_before[m] != made[m]) begin
      fail($sformatf("%s: TMR_UPSET moved by %0d over %0d upset clocks", modem_name[m],
                     count_after[m] - count_before[m], made[m]));
    end
    if (made[m] != 0 && !session) periphery_check_irq_bit(m, $clog2(IRQ_TMR_UPSET));
    if (made[m] != 0 && session) begin
      int unsigned polls = host[m].irq_counts[$clog2(IRQ_TMR_UPSET)] - polls_before[m];
      progress($sformatf("%s: the host model saw and cleared tmr_upset in %0d polls", modem_name[m], polls));
      if (polls == 0) fail($sformatf("%s: tmr_upset never seen by the host model", modem_name[m]));
    end
  end
  if (session) begin
    wait_idle(arg("phase_limit", 100_000_000));
    if (host[0].session_ends + host[1].session_ends != 0) fail("the session ended under voted-register upsets");
    modem_finish(1'b0);
  end
  periphery_pass();
endtask

// ---------------------------------------------------------------------------
// Adaptation
// ---------------------------------------------------------------------------

// Robustness order of the code rates: 1/2, 2/3, 4/5, uncoded
function automatic int periphery_rate_rank(logic [31:0] rate);
  case (rate)
    RATE_1_2: return 0;
    RATE_2_3: return 1;
    RATE_4_5: return 2;
    default: return 3;
  endcase
endfunction

task automatic periphery_adapt_test();
  real high = real'(arg("high_tenths", 160)) / 10.0;
  real low = real'(arg("low_tenths", 30)) / 10.0;
  real middle = real'(arg("middle_tenths", 60)) / 10.0;
  real levels[4][2];
  logic [31:0] adapt;
  int unsigned up_code, down_code;
  logic [31:0] rate[2];
  int unsigned ups[2];
  bit committed[2] = '{1'b1, 1'b1};
  modem_setup();
  for (int m = 0; m < 2; m++) setup[m].pin_code_rate = 1'b0;
  adapt = setup[0].adapt;
  up_code = adapt[7:0];
  down_code = adapt[15:8];

  // Levels of the channel from A and from B. The fade is one way, because a
  // report below the down threshold cannot come back over a link that fades
  // at the same time.
  levels = '{'{high, high}, '{low, high}, '{middle, high}, '{high, high}};
  bring_up();
  counters_exact = 1'b0;
  traffic = 1'b1;
  for (int m = 0; m < 2; m++) begin
    regs[m].rd(STATUS, rate[m]);
    rate[m] = status_code_rate(rate[m]);
    ups[m] = host[m].session_ups;
  end

  foreach (levels[phase]) begin
    int unsigned code[2];
    longint unsigned start = cycle;
    for (int m = 0; m < 2; m++) begin
      code[m] = int'(4.0 * (levels[phase][m] + 8.0));
      channel[m].set_noise(levels[phase][m], channel[m].power);
    end
    progress($sformatf("phase %0d: Es/N0 %0.1f dB from A (code %0d), %0.1f dB from B (code %0d), up at %0d, down below %0d",
                                 phase, levels[phase][0], code[0], levels[phase][1], code[1], up_code, down_code));
    queue_traffic(arg("frames", 16), arg("exp_frames", 2));
    while (cycle - start < arg("phase_clocks", 3_000_000)) begin
      repeat (2000) @(posedge clk);
      for (int m = 0; m < 2; m++) begin
        logic [31:0] value;
        logic [31:0] now;
        regs[m].rd(STATUS, value);
        now = status_code_rate(value);
        committed[m] = (value & STATUS_COMMITTED) != 0;
        if (now != rate[m]) begin
          int step = periphery_rate_rank(now) - periphery_rate_rank(rate[m]);
          cover_rate_from = rate[m];
          cover_rate_to = now;
          cover_rate_step = 4 * cover_rate_from + cover_rate_to;
          rate_cover.sample();
          note($sformatf("%s: transmit code rate %0d to %0d", modem_name[m], rate[m], now));

          // Every commit starts at rate 1/2, and so does a side that has lost
          // its committed parameters, so a jump there needs one of the two
          if (step != 1 && step != -1 && now == RATE_1_2 && !committed[m]) begin
            note($sformatf("%s: code rate back at 1/2 with the parameters no longer committed", modem_name[m]));
            rate[m] = now;
            continue;
          end
          if (step != 1 && step != -1) begin
            longint unsigned asked = cycle;
            while (host[m].session_ups == ups[m] && cycle - asked < 20_000) @(posedge clk);
            if (now == RATE_1_2 && host[m].session_ups != ups[m]) begin
              note($sformatf("%s: code rate back at 1/2 on a new commit", modem_name[m]));
            end else begin
              fail($sformatf("%s: code rate jumped from %0d to %0d", modem_name[m], rate[m], now));
            end
            ups[m] = host[m].session_ups;
            rate[m] = now;
            continue;
          end

          // Reports of the previous level still arrive for a while
          if (cycle - start < arg("settle_clocks", 300_000)) begin
            rate[m] = now;
            continue;
          end
          if (code[m] >= up_code && step < 0) fail($sformatf("%s: code rate stepped down at Es/N0 %0.1f dB", modem_name[m], levels[phase][m]));
          if (code[m] < down_code && step > 0) fail($sformatf("%s: code rate stepped up at Es/N0 %0.1f dB", modem_name[m], levels[phase][m]));
          if (code[m] < up_code && code[m] >= down_code) fail($sformatf("%s: code rate changed inside the hysteresis band", modem_name[m]));
          rate[m] = now;
        end
      end
      if (host[0].idle() && host[1].idle()) queue_traffic(arg("frames", 16), 0);
    end

    // Clear of a threshold by 1 dB, the rate ends at its end of the ladder
    for (int m = 0; m < 2; m++) begin
      if (!committed[m]) begin
        note($sformatf("%s: not committed at the end of phase %0d, so its rate is not checked", modem_name[m], phase));
        continue;
      end
      if (code[m] >= up_code + 4 && rate[m] != RATE_UNCODED) fail($sformatf("%s: code rate %0d at the end of a phase at %0.1f dB", modem_name[m], rate[m], levels[phase][m]));
      if (code[m] + 4 <= down_code && rate[m] != RATE_1_2) fail($sformatf("%s: code rate %0d at the end of a phase at %0.1f dB", modem_name[m], rate[m], levels[phase][m]));
    end
  end
  wait_idle(arg("phase_limit", 100_000_000));
  for (int m = 0; m < 2; m++) begin
    if (board.streams[m][0].skipped != 0) fail($sformatf("%s: SEQ frames lost across rate changes", modem_name[m]));
  end
  modem_finish(1'b0);
endtask

// ---------------------------------------------------------------------------
// Teardown
// ---------------------------------------------------------------------------

task automatic periphery_teardown_test();
  int unsigned cause = arg("cause", END_HOST);
  periphery_macro_t store[$];
  longint unsigned mark;
  logic [31:0] value;
  longint unsigned start;
  int unsigned ends_before;
  int unsigned peer_ends_before;
  modem_setup();
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;
  setup[0].auto_rehail = 1'b1;

  // Unconfirmed frames are not posted again, so the ring empties at the end
  setup[0].resend_unconfirmed = 1'b0;
  bring_up();
  counters_exact = 1'b0;
  stall_limit = arg("stall_limit", 40_000_000);

  // A has SEQ frames outstanding whose acknowledgments are cut
  periphery_macros(0, 2048, 39, "", store);
  channel[1].cut = 1'b1;
  if (cause == END_WATCHDOG) channel[0].cut = 1'b1;
  hailing_watch = 1'b1;
  fork
    watch_hailing(0);
    watch_hailing(1);
  join_none
  periphery_record(store, 1'b1);
  mark = cycle;
  traffic = 1'b1;
  for (int k = 0; k < arg("frames", 6); k++) host[0].queue_seq(periphery_frame(1'b0, 0, lengths.pick()));
  host[0].kick = 1'b1;
  repeat (arg("hold_clocks", 200_000)) @(posedge clk);
  ends_before = host[0].session_ends;
  progress($sformatf("provoking a session end with cause %0d", cause));

  case (cause)
    END_HOST: regs[0].wr(CMD, CMD_TEARDOWN);
    END_REFETCH_ERROR: begin
      periphery_macro_t written[$];
      foreach (host[0].seq_ring.buffers[slot]) memory[0].add_error(host[0].seq_ring.buffers[slot], PAYLOAD_BYTES_MAX, 1'b0);
      periphery_written(store, mark, written);
      if (written.size() == 0) stall("no frame store word written for the held frames");
      begin
        int unsigned candidates[$];
        periphery_written_words(written[0], mark, candidates);
        if (candidates.size() == 0) stall("no payload word of a held frame to upset");
        @(negedge clk);
        void'(periphery_flip(written[0], candidates[$urandom_range(candidates.size() - 1)], 2));
        periphery_cover_memory(0, 2, 3);
      end
    end
    default: ;
  endcase

  peer_ends_before = host[1].session_ends;
  start = cycle;
  while (host[0].session_ends == ends_before && cycle - start < arg("end_limit", 20_000_000)) begin
    @(posedge clk);
    if (cycle % 100_000 == 0) host[0].kick = 1'b1;
  end
  if (host[0].session_ends == ends_before) stall($sformatf("no session end with cause %0d", cause));
  regs[0].rd(END_CAUSE, value);
  cover_end_cause = value[2:0];
  end_cover.sample();
  if (value[2:0] != cause) fail($sformatf("A: END_CAUSE %0d, expected %0d", value[2:0], cause));
  periphery_record(store, 1'b0);
  progress($sformatf("A ended its session with cause %0d after %0d clocks", value[2:0], cycle - start));
  if (cause == END_REFETCH_ERROR) begin
    regs[0].rd(SEQ_RING + RING_CTRL, value);
    if (value & RING_STOPPED) fail("A: SEQ ring stopped by a read error while fetching again");
    if (host[0].dma_errors != 0) fail("A: dma_error raised by a read error while fetching again");
    memory[0].clear_errors();
  end

  // The peer hears the teardown word, except when both directions are cut
  if (cause != END_WATCHDOG) begin
    start = cycle;
    while (host[1].session_ends == peer_ends_before && cycle - start < arg("peer_limit", 1_000_000)) @(posedge clk);
    if (host[1].session_ends == peer_ends_before) begin
      fail($sformatf("B: no session end within %0d clocks of A's end with cause %0d", arg("peer_limit", 1_000_000), cause));
    end else if (host[1].end_cause != END_PEER) begin
      fail($sformatf("B: session ended with cause %0d after A's end with cause %0d, expected %0d (teardown word)",
                     host[1].end_cause, cause, END_PEER));
    end
  end

  hailing_watch = 1'b0;
  check_cut_move(0, mark);
  if (cause == END_WATCHDOG) check_cut_move(1, mark);

  // Every outstanding SEQ descriptor completes as unconfirmed
  start = cycle;
  while (host[0].seq_ring.handed != 0 && cycle - start < 2_000_000) begin
    repeat (1000) @(posedge clk);
    host[0].kick = 1'b1;
  end
  if (host[0].seq_ring.handed != 0) fail($sformatf("A: %0d SEQ descriptors still open after the session end", host[0].seq_ring.handed));
  if (board.streams[0][0].unconfirmed == 0) fail("A: no SEQ frame completed as unconfirmed");

  // Hailing again, then a new session carries the resent frames
  channel[0].cut = 1'b0;
  channel[1].cut = 1'b0;
  foreach (host[0].state_seen[s]) host[0].state_seen[s] = 0;
  start = cycle;
  while (host[0].state_seen[2] == 0 && cycle - start < arg("session_limit", 40_000_000)) @(posedge clk);
  if (host[0].state_seen[2] == 0) fail("A did not hail again after the session end");
  wait_session(arg("rehail_limit", 4_000_000), 2);
  queue_traffic(arg("frames_after", 3), 1);
  wait_idle(arg("phase_limit", 100_000_000));
  modem_finish(1'b0);
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

task automatic periphery_group(string name, output bit found);
  found = 1'b1;
  progress($sformatf("test %s", name));
  case (name)
    "irq": periphery_irq_test();
    "parity": periphery_parity_test();
    "scrub": periphery_scrub_test();
    "fetch_error": periphery_fetch_error_test();
    "reset_ports": periphery_reset_ports_test();
    "reset_each": periphery_reset_each_test();
    "counters": periphery_counters_test();
    "snapshot": periphery_snapshot_test();
    "shadow_apply": periphery_shadow_apply_test();
    "errors": periphery_errors_test();
    "voted": periphery_voted_test();
    "adapt": periphery_adapt_test();
    "teardown": periphery_teardown_test();
    default: found = 1'b0;
  endcase
endtask
