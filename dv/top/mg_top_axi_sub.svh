// AXI4 subordinate in front of a host memory

class mg_top_axi_sub;
  virtual mg_top_axi_if vif;
  mg_top_memory mem;
  string name;

  // Timing knobs
  int unsigned max_reads = 6;
  int unsigned max_writes = 6;
  int unsigned latency_min = 2;
  int unsigned latency_max = 40;
  int unsigned ready_percent = 70;
  int unsigned gap_percent = 20;
  bit reorder = 1'b1;

  // The frame store initializes for 2,048 clocks after reset, and the DMA waits for it
  int unsigned quiet_after_reset = 2048;
  longint unsigned released_at = 0;
  bit in_reset = 1'b1;

  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned done;
    longint unsigned due;
    bit error;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0] strobe;
    logic last;
  } beat_t;

  burst_t reads[$];
  burst_t read_now;
  bit reading = 1'b0;
  bit r_shown = 1'b0;

  burst_t writes[$];
  beat_t early_beats[$];
  burst_t responses[$];
  bit b_shown = 1'b0;

  // Statistics
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned read_beats = 0;
  int unsigned write_beats = 0;
  int unsigned error_responses = 0;
  int unsigned most_reads = 0;
  int unsigned most_writes = 0;
  int unsigned page_ends = 0;

  function new(string name, virtual mg_top_axi_if vif, mg_top_memory mem);
    this.name = name;
    this.vif = vif;
    this.mem = mem;
  endfunction

  function void flush();
    reads.delete();
    writes.delete();
    early_beats.delete();
    responses.delete();
    reading = 1'b0;
    r_shown = 1'b0;
    b_shown = 1'b0;
  endfunction

  function void drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endfunction

  function bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function longint unsigned due_time();
    return cycle + $urandom_range(latency_max, latency_min);
  endfunction

  // Checks common to both address channels
  function void check_request(string kind, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst);
    longint unsigned bytes = (longint'(len) + 1) * 8;
    if (cycle - released_at < quiet_after_reset) begin
      fail($sformatf("%s %s request %0d clocks after reset, before the frame store is ready", name,
                     kind, cycle - released_at));
    end
    if (burst != 2'b01) fail($sformatf("%s %s burst type %0d, not INCR", name, kind, burst));
    if (size != 3'd3) fail($sformatf("%s %s size %0d, not 8 bytes", name, kind, size));
    if (addr[2:0] != 0) fail($sformatf("%s %s address 0x%0h not 8-byte aligned", name, kind, addr));
    if ((addr & 48'hFFF) + bytes > 4096) begin
      fail($sformatf("%s %s at 0x%0h of %0d beats crosses 4 KiB", name, kind, addr, len + 1));
    end
    if (((addr + bytes) & 48'hFFF) == 0) page_ends++;
  endfunction

  // First entry of each ID that is due, then one of them at random
  function int pick(const ref burst_t list[$]);
    int eligible[$];
    bit [15:0] blocked = '0;
    foreach (list[i]) begin
      if (!blocked[list[i].id] && list[i].due <= cycle) eligible.push_back(i);
      blocked[list[i].id] = 1'b1;
      if (!reorder) break;
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size() - 1)];
  endfunction

  // Store one write beat in the oldest open burst
  function void take_beat(beat_t beat);
    int open = -1;
    foreach (writes[i]) begin
      if (writes[i].done < writes[i].beats) begin
        open = i;
        break;
      end
    end
    if (open < 0) begin
      early_beats.push_back(beat);
      return;
    end
    begin
      longint unsigned addr = writes[open].addr + 8 * writes[open].done;
      bit last = writes[open].done == writes[open].beats - 1;
      if (beat.last !== last) begin
        fail($sformatf("%s WLAST %0b on beat %0d of %0d at 0x%0h", name, beat.last,
                       writes[open].done + 1, writes[open].beats, writes[open].addr));
      end
      if (!mem.may_write(addr, beat.strobe)) begin
        mem.write_violations++;
        fail($sformatf("%s write to 0x%0h strobes %02h outside the modem's buffers", name, addr,
                       beat.strobe));
      end
      if (mem.error_at(addr, 1'b1)) writes[open].error = 1'b1;
      else mem.write_word(addr, beat.data, beat.strobe);
      writes[open].done++;
      write_beats++;
      if (writes[open].done == writes[open].beats) begin
        burst_t finished = writes[open];
        finished.due = due_time();
        responses.push_back(finished);
        writes.delete(open);
      end
    end
  endfunction

  // One clock: take the handshakes of this edge, then drive the next values
  function void step();
    if (vif.rst_n !== 1'b1) begin
      flush();
      drive_idle();
      in_reset = 1'b1;
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      released_at = cycle;
    end

    if (vif.arvalid && vif.arready) begin
      burst_t request;
      check_request("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      request.id = vif.arid;
      request.addr = vif.araddr;
      request.beats = int'(vif.arlen) + 1;
      request.done = 0;
      request.due = due_time();
      request.error = 1'b0;
      reads.push_back(request);
      read_bursts++;
    end

    if (vif.awvalid && vif.awready) begin
      burst_t request;
      check_request("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      request.id = vif.awid;
      request.addr = vif.awaddr;
      request.beats = int'(vif.awlen) + 1;
      request.done = 0;
      request.due = 0;
      request.error = 1'b0;
      writes.push_back(request);
      write_bursts++;
      while (early_beats.size() > 0 && writes[$].done < writes[$].beats) begin
        take_beat(early_beats.pop_front());
      end
    end

    if (vif.wvalid && vif.wready) begin
      beat_t beat;
      beat.data = vif.wdata;
      beat.strobe = vif.wstrb;
      beat.last = vif.wlast;
      take_beat(beat);
    end

    if (r_shown && vif.rready) begin
      r_shown = 1'b0;
      read_beats++;
      read_now.done++;
      if (read_now.done == read_now.beats) reading = 1'b0;
    end

    if (b_shown && vif.bready) begin
      b_shown = 1'b0;
      void'(responses.pop_front());
    end

    if (reads.size() + reading > most_reads) most_reads = reads.size() + reading;
    if (writes.size() + responses.size() > most_writes) most_writes = writes.size() + responses.size();

    // Address and data readiness
    vif.arready <= reads.size() + reading < max_reads && chance(ready_percent);
    vif.awready <= writes.size() + responses.size() < max_writes && chance(ready_percent);
    vif.wready <= chance(ready_percent);

    // Read data, one burst at a time
    if (!r_shown) begin
      if (!reading) begin
        int index = pick(reads);
        if (index >= 0) begin
          read_now = reads[index];
          reads.delete(index);
          reading = 1'b1;
        end
      end
      if (reading && !chance(gap_percent)) begin
        longint unsigned addr = read_now.addr + 8 * read_now.done;
        bit bad = mem.error_at(addr, 1'b0);
        if (!mem.may_read(addr)) begin
          mem.read_violations++;
          fail($sformatf("%s read of 0x%0h outside the modem's rings and buffers", name, addr));
        end
        if (bad) error_responses++;
        vif.rid <= read_now.id;
        vif.rdata <= bad ? 64'hBAD0_BAD0_BAD0_BAD0 : mem.read_word(addr);
        vif.rresp <= bad ? 2'b10 : 2'b00;
        vif.rlast <= read_now.done == read_now.beats - 1;
        r_shown = 1'b1;
      end
    end
    vif.rvalid <= r_shown;

    // Write responses, in order within an ID
    if (!b_shown && responses.size() > 0) begin
      int index = pick(responses);
      if (index >= 0 && !chance(gap_percent)) begin
        burst_t chosen = responses[index];
        responses.delete(index);
        responses.push_front(chosen);
        if (chosen.error) error_responses++;
        vif.bid <= chosen.id;
        vif.bresp <= chosen.error ? 2'b10 : 2'b00;
        b_shown = 1'b1;
      end
    end
    vif.bvalid <= b_shown;
  endfunction

  function string summary();
    return $sformatf("%s: %0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d error responses, up to %0d reads and %0d writes outstanding, %0d ending on a 4 KiB page edge",
                     name, read_bursts, read_beats, write_bursts, write_beats, error_responses,
                     most_reads, most_writes, page_ends);
  endfunction
endclass
