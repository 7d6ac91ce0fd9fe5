// Link layer transaction model

package mg_link_model_pkg;
  import mg_pkg::*;

  typedef byte unsigned byte_q_t[$];
  typedef logic [63:0] word_q_t[$];
  typedef logic [CW_W-1:0] cw_q_t[$];

  localparam int unsigned HEADER_BYTES = 8;
  localparam int unsigned CRC_BYTES = 4;

  // ---------------------------------------------------------------------------
  // CRC-32 and byte packing
  // ---------------------------------------------------------------------------

  // Reflected polynomial 0xEDB88320, initial ones, final inversion (zlib)
  function automatic logic [31:0] crc32(const ref byte_q_t data, input int unsigned count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int unsigned index = 0; index < count; index++) begin
      crc ^= 32'(data[index]);
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Check the CRC against zlib once; returns the number of mismatches
  function automatic int unsigned check_crc_vectors(string path);
    int          file;
    int          count;
    int unsigned mismatches = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FATAL: cannot open %s", path);
      return 1;
    end
    void'($fscanf(file, "%d", count));
    for (int index = 0; index < count; index++) begin
      int             length;
      logic    [31:0] want;
      byte_q_t        data;
      void'($fscanf(file, "%d %h", length, want));
      while (data.size() < length) begin
        string line;
        void'($fscanf(file, "%s", line));
        for (int position = 0; position + 1 < line.len(); position += 2) begin
          data.push_back(byte'(line.substr(position, position + 1).atohex()));
        end
      end
      if (crc32(data, data.size()) != want) begin
        $display("ERROR: CRC of vector %0d (%0d bytes) is %08h, zlib gives %08h", index, length,
                 crc32(data, data.size()), want);
        mismatches++;
      end
    end
    $fclose(file);
    return mismatches;
  endfunction

  // Byte b sits in bits 8(b mod 8) + 7 down to 8(b mod 8) of word floor(b/8)
  function automatic word_q_t bytes_to_words(const ref byte_q_t data, input int unsigned words);
    word_q_t packed_words;
    for (int unsigned word = 0; word < words; word++) begin
      logic [63:0] value = '0;
      for (int unsigned lane = 0; lane < 8; lane++) begin
        if (8 * word + lane < data.size()) value[8*lane+:8] = data[8*word+lane];
      end
      packed_words.push_back(value);
    end
    return packed_words;
  endfunction

  function automatic byte_q_t words_to_bytes(const ref word_q_t words);
    byte_q_t data;
    foreach (words[word]) begin
      for (int unsigned lane = 0; lane < 8; lane++) data.push_back(words[word][8*lane+:8]);
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------

  function automatic int unsigned size_words(mg_blk_size_e size);
    case (size)
      SIZE_512: return 8;
      SIZE_768: return 12;
      default:  return 16;
    endcase
  endfunction

  // Smallest size class that holds the bytes left of a frame
  function automatic mg_blk_size_e size_for(int unsigned bytes_left);
    if (bytes_left > 96) return SIZE_1024;
    if (bytes_left > 64) return SIZE_768;
    return SIZE_512;
  endfunction

  function automatic string type_name(mg_blk_type_e btype);
    case (btype)
      BLK_FRAME_START: return "start";
      BLK_FRAME_CONT:  return "cont";
      BLK_CONTROL:     return "control";
      default:         return "idle";
    endcase
  endfunction

  class link_block;
    mg_blk_hdr_t        hdr;
    logic        [63:0] beats         [$];
    bit                 uncorrectable;
    bit                 mem_error;
    string              note;

    function new(mg_blk_type_e btype = BLK_IDLE, mg_blk_size_e size = SIZE_512,
                 mg_rate_e rate = RATE_UNCODED);
      hdr = '{size: size, btype: btype, rate: rate};
    endfunction

    function link_block copy();
      link_block other = new(hdr.btype, hdr.size, hdr.rate);
      other.beats = beats;
      other.uncorrectable = uncorrectable;
      other.mem_error = mem_error;
      other.note = note;
      return other;
    endfunction

    function string describe();
      return $sformatf(
          "%s K'=%0d rate %0d%s%s%s",
          type_name(
              hdr.btype
          ),
          64 * beats.size(),
          hdr.rate,
          uncorrectable ? " uncorrectable" : "",
          mem_error ? " memory error" : "",
          note == "" ? "" : {" (", note, ")"}
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  class link_frame;
    mg_session_t                          session;
    mg_frame_type_e                       ftype;
    mg_seq_t                              seq;
    int unsigned                          len;
    logic               [LINK_ADDR_W-1:0] addr;
    byte_q_t                              payload;
    int unsigned                          id;

    static int unsigned                   next_id  = 0;

    function new();
      id = next_id++;
      session = '0;
      ftype = FRAME_SEQ;
      seq = '0;
      len = 0;
      addr = '0;
    endfunction

    function void fill_random(int unsigned length);
      len = length;
      payload.delete();
      repeat (length) payload.push_back(byte'($urandom));
    endfunction

    function link_frame copy();
      link_frame other = new();
      other.session = session;
      other.ftype = ftype;
      other.seq = seq;
      other.len = len;
      other.addr = addr;
      other.payload = payload;
      other.id = id;
      return other;
    endfunction

    function logic [63:0] header_word();
      mg_frame_hdr_t header = '0;
      header.session = session;
      header.ftype = ftype;
      header.seq = seq;
      header.len = mg_len_t'(len);
      header.link_addr = addr;
      return header;
    endfunction

    function void set_header(logic [63:0] word);
      mg_frame_hdr_t header = word;
      session = header.session;
      ftype = header.ftype;
      seq = header.seq;
      len = header.len;
      addr = header.link_addr;
    endfunction

    // Payload words 1 to ceil(len/8), zero after the payload
    function word_q_t payload_words();
      return bytes_to_words(payload, (len + 7) / 8);
    endfunction

    // Stored frame: header word and payload words
    function word_q_t stored_words();
      word_q_t words = payload_words();
      words.push_front(header_word());
      return words;
    endfunction

    // Header, payload and CRC as sent
    function byte_q_t air_bytes();
      byte_q_t        data;
      logic    [63:0] header = header_word();
      logic    [31:0] crc;
      for (int unsigned lane = 0; lane < HEADER_BYTES; lane++) data.push_back(header[8*lane+:8]);
      foreach (payload[index]) data.push_back(payload[index]);
      crc = crc32(data, data.size());
      for (int unsigned lane = 0; lane < CRC_BYTES; lane++) data.push_back(crc[8*lane+:8]);
      return data;
    endfunction

    // Segment into frame blocks at one code rate
    function void to_blocks(mg_rate_e rate, ref link_block blocks[$]);
      byte_q_t     data = air_bytes();
      int unsigned offset = 0;
      blocks.delete();
      while (offset < data.size()) begin
        int unsigned  left = data.size() - offset;
        mg_blk_size_e size = size_for(left);
        link_block    block = new(offset == 0 ? BLK_FRAME_START : BLK_FRAME_CONT, size, rate);
        byte_q_t      chunk;
        for (int unsigned index = 0; index < 8 * size_words(size); index++) begin
          chunk.push_back(offset + index < data.size() ? data[offset+index] : 8'h00);
        end
        block.beats = bytes_to_words(chunk, size_words(size));
        blocks.push_back(block);
        offset += 8 * size_words(size);
      end
    endfunction

    function bit same_payload(link_frame other);
      return other.ftype == ftype && other.len == len && other.payload == payload;
    endfunction

    function bit same(link_frame other);
      return other.session == session && other.ftype == ftype && other.seq == seq
          && other.len == len && other.addr == addr && other.payload == payload;
    endfunction

    function string describe();
      return $sformatf(
          "%s seq %0d session %0d len %0d addr %04h (frame %0d)",
          ftype == FRAME_EXP ? "EXP" : "SEQ",
          seq,
          session,
          len,
          addr,
          id
      );
    endfunction
  endclass

  // Size class of a frame's first block
  function automatic mg_blk_size_e first_size(int unsigned len);
    return size_for(len + HEADER_BYTES + CRC_BYTES);
  endfunction

  // ---------------------------------------------------------------------------
  // Control blocks and PLCWs
  // ---------------------------------------------------------------------------

  // Words 0 to 14 and their CRC-32 in word 15, two words a beat
  function automatic link_block control_block(cw_q_t words, mg_rate_e rate);
    link_block            block = new(BLK_CONTROL, SIZE_512, rate);
    logic      [CW_W-1:0] all_words                                [16];
    byte_q_t              data;
    for (int unsigned word = 0; word < CTRL_WORDS_PER_BLK; word++) begin
      all_words[word] = word < words.size() ? words[word] : '0;
      for (int unsigned lane = 0; lane < 4; lane++) data.push_back(all_words[word][8*lane+:8]);
    end
    all_words[15] = crc32(data, data.size());
    for (int unsigned beat = 0; beat < 8; beat++) begin
      block.beats.push_back({all_words[2*beat+1], all_words[2*beat]});
    end
    return block;
  endfunction

  // Check a control block and return its non-null words
  function automatic bit parse_control(link_block block, ref cw_q_t words);
    byte_q_t        data;
    logic    [31:0] crc;
    words.delete();
    if (block.beats.size() != 8) return 1'b0;
    for (int unsigned word = 0; word < CTRL_WORDS_PER_BLK; word++) begin
      logic [31:0] value = block.beats[word/2][32*(word%2)+:32];
      for (int unsigned lane = 0; lane < 4; lane++) data.push_back(value[8*lane+:8]);
      if (value != '0) words.push_back(value);
    end
    crc = block.beats[7][63:32];
    return crc == crc32(data, data.size());
  endfunction

  function automatic logic [CW_W-1:0] plcw_word(mg_session_t session, mg_seq_t nr, mg_seq_t vr,
                                                bit retransmit, logic [ESN0_W-1:0] esn0);
    mg_plcw_t plcw;
    plcw.cw_type = CW_PLCW;
    plcw.session = session;
    plcw.nr = nr;
    plcw.vr = vr;
    plcw.retransmit = retransmit;
    plcw.esn0 = esn0[6:0];
    return plcw;
  endfunction

  function automatic bit is_plcw(logic [CW_W-1:0] word);
    mg_plcw_t plcw = word;
    return plcw.cw_type == CW_PLCW;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive framing rules
  // ---------------------------------------------------------------------------

  typedef enum int {
    RX_FRAME_OK,
    RX_CRC_ERROR,
    RX_LEN_ERROR,
    RX_PARTIAL_DROP,
    RX_ADDR_MISMATCH,
    RX_NO_BUFFER,
    RX_CTRL_OK,
    RX_CTRL_BAD,
    RX_EVENTS
  } rx_event_e;

  function automatic string rx_event_name(rx_event_e event_id);
    case (event_id)
      RX_FRAME_OK:      return "frame ok";
      RX_CRC_ERROR:     return "CRC error";
      RX_LEN_ERROR:     return "length error";
      RX_PARTIAL_DROP:  return "partial drop";
      RX_ADDR_MISMATCH: return "address mismatch";
      RX_NO_BUFFER:     return "no buffer";
      RX_CTRL_OK:       return "control ok";
      default:          return "control bad";
    endcase
  endfunction

  // Blocks in, frames and control words out, as the framing unit must do it
  class cs_rx_model;
    logic         [LINK_ADDR_W-1:0] local_addr;
    int unsigned                    counts     [RX_EVENTS];
    link_frame                      frames     [        $];
    cw_q_t                          words;
    bit                             assembling;
    byte_q_t                        collected;
    int unsigned                    air_len;
    mg_blk_size_e                   next_size;

    function void drop_partial();
      if (assembling) counts[RX_PARTIAL_DROP]++;
      assembling = 1'b0;
    endfunction

    function void take(link_block block, bit buffer_free);
      mg_blk_type_e btype = block.hdr.btype;
      bit           frame_block = btype inside {BLK_FRAME_START, BLK_FRAME_CONT};

      // Unusable blocks
      if (block.uncorrectable || block.mem_error || block.hdr.size == SIZE_RSVD
          || btype == BLK_IDLE) begin
        if (frame_block) drop_partial();
        if (btype == BLK_CONTROL) counts[RX_CTRL_BAD]++;
        return;
      end

      // Control words go out between frame blocks
      if (btype == BLK_CONTROL) begin
        cw_q_t found;
        if (block.hdr.size == SIZE_512 && parse_control(block, found)) begin
          counts[RX_CTRL_OK]++;
          foreach (found[index]) words.push_back(found[index]);
        end else begin
          counts[RX_CTRL_BAD]++;
        end
        return;
      end

      if (btype == BLK_FRAME_START) begin
        mg_frame_hdr_t header = block.beats[0];
        drop_partial();
        if (!buffer_free) begin
          counts[RX_NO_BUFFER]++;
          return;
        end
        if (header.len > PAYLOAD_BYTES_MAX || block.hdr.size != first_size(header.len)) begin
          counts[RX_LEN_ERROR]++;
          return;
        end
        if (header.link_addr != local_addr) begin
          counts[RX_ADDR_MISMATCH]++;
          return;
        end
        assembling = 1'b1;
        collected.delete();
        air_len = header.len + HEADER_BYTES + CRC_BYTES;
      end else begin
        if (!assembling) return;
        if (block.hdr.size != next_size) begin
          counts[RX_LEN_ERROR]++;
          assembling = 1'b0;
          return;
        end
      end

      // Append the block and close the frame at its last CRC byte
      begin
        byte_q_t data = words_to_bytes(block.beats);
        foreach (data[index]) if (collected.size() < air_len) collected.push_back(data[index]);
      end
      if (collected.size() < air_len) begin
        next_size = size_for(air_len - collected.size());
        return;
      end
      assembling = 1'b0;
      begin
        logic [31:0] crc;
        for (int unsigned lane = 0; lane < CRC_BYTES; lane++) begin
          crc[8*lane+:8] = collected[air_len-CRC_BYTES+lane];
        end
        if (crc != crc32(collected, air_len - CRC_BYTES)) begin
          counts[RX_CRC_ERROR]++;
        end else begin
          link_frame frame = new();
          word_q_t   header_words;
          header_words.push_back('0);
          for (int unsigned lane = 0; lane < HEADER_BYTES; lane++) begin
            header_words[0][8*lane+:8] = collected[lane];
          end
          frame.set_header(header_words[0]);
          for (int unsigned index = 0; index < frame.len; index++) begin
            frame.payload.push_back(collected[HEADER_BYTES+index]);
          end
          frames.push_back(frame);
          counts[RX_FRAME_OK]++;
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Go-back-n sender and receiver
  // ---------------------------------------------------------------------------

  localparam int unsigned SEQ_MOD = 1 << SEQ_W;

  // Distance from one sequence number forward to another
  function automatic int unsigned seq_ahead(mg_seq_t to, mg_seq_t from);
    return (int'(to) - int'(from) + SEQ_MOD) % SEQ_MOD;
  endfunction

  typedef enum int {
    SEND_NEW,
    SEND_AGAIN,
    SEND_EXP,
    SEND_WRONG
  } send_kind_e;

  class arq_sender_model;
    int unsigned window;
    int unsigned retx_limit;
    mg_session_t session;
    mg_seq_t     va;
    mg_seq_t     ns;
    mg_seq_t     vs;
    mg_seq_t     next_seq;
    link_frame   outstanding     [$];
    link_frame   queued          [$];
    link_frame   exp_queued      [$];
    link_frame   exp_dropped     [$];
    link_frame   recent          [$];
    link_frame   released        [$];
    int unsigned retransmissions;
    bit          go_back_pending;
    bit          hold;
    mg_seq_t     hold_vr;
    bit          limit_reached;
    int unsigned go_backs;
    int unsigned timeouts;
    int unsigned resent;
    int unsigned ignored_plcws;

    function new(int unsigned window_size, int unsigned limit);
      window = window_size == 0 ? 1 : window_size;
      retx_limit = limit;
      reset();
    endfunction

    function void reset();
      session = '0;
      va = '0;
      ns = '0;
      vs = '0;
      next_seq = '0;
      outstanding.delete();
      queued.delete();
      exp_queued.delete();
      released.delete();
      recent.delete();
      retransmissions = 0;
      go_back_pending = 1'b0;
      hold = 1'b0;
      limit_reached = 1'b0;
    endfunction

    // A frame taken from the host; SEQ frames get their number here
    function void queue(link_frame frame);
      frame.session = session;
      if (frame.ftype == FRAME_EXP) begin
        frame.seq = '0;
        exp_queued.push_back(frame);
      end else begin
        frame.seq = next_seq++;
        queued.push_back(frame);
      end
    endfunction

    function int unsigned in_flight();
      return seq_ahead(vs, va);
    endfunction

    // The SEQ frame a request must name when no EXP frame waits
    function link_frame expected_seq();
      if (ns != vs) return outstanding[seq_ahead(ns, va)];
      if (queued.size() > 0 && in_flight() < window) return queued[0];
      return null;
    endfunction

    // The sender timer runs while a frame is unacknowledged and no go-back is pending
    function bit timer_runs();
      return va != vs && !go_back_pending;
    endfunction

    // The frame a request offered now must name (EXP first)
    function link_frame choice();
      if (exp_queued.size() > 0) return exp_queued[0];
      return expected_seq();
    endfunction

    // A request taken by the framing unit. It was chosen when it was offered, so a go-back
    // that came in meanwhile moves N(S) but does not change the frame.
    function send_kind_e sent(link_frame frame);
      int unsigned offset;
      if (frame.ftype == FRAME_EXP) begin
        foreach (exp_dropped[index]) begin
          if (exp_dropped[index].same_payload(frame)) begin
            exp_dropped.delete(index);
            return SEND_EXP;
          end
        end
        if (exp_queued.size() == 0 || !exp_queued[0].same_payload(frame)) return SEND_WRONG;
        void'(exp_queued.pop_front());
        return SEND_EXP;
      end
      // A resend offered before an acknowledgment passed it still goes
      foreach (recent[index]) if (recent[index].same(frame)) return SEND_AGAIN;
      offset = seq_ahead(frame.seq, va);
      if (offset < in_flight()) begin
        if (!frame.same(outstanding[offset])) return SEND_WRONG;
        if (frame.seq == ns) begin
          if (go_back_pending) begin
            go_back_pending = 1'b0;
            retransmissions++;
          end
          ns++;
        end
        resent++;
        return SEND_AGAIN;
      end
      if (frame.seq != vs || queued.size() == 0 || !frame.same(queued[0])) return SEND_WRONG;
      outstanding.push_back(queued.pop_front());
      if (ns == vs) ns++;
      vs++;
      return SEND_NEW;
    endfunction

    // A double error in a queued EXP frame drops it. One already offered may still be taken.
    function void drop_exp(link_frame frame);
      foreach (exp_queued[index]) begin
        if (exp_queued[index] == frame) begin
          exp_queued.delete(index);
          exp_dropped.push_back(frame);
          return;
        end
      end
    endfunction

    // An aborted SEQ frame goes again at once, without counting
    function void aborted(link_frame frame);
      if (frame.ftype == FRAME_SEQ && seq_ahead(
              frame.seq, va
          ) < in_flight() && seq_ahead(
              ns, va
          ) > seq_ahead(
              frame.seq, va
          )) begin
        ns = frame.seq;
      end
    endfunction

    function void go_back(mg_seq_t resume);
      if (retransmissions >= retx_limit) begin
        limit_reached = 1'b1;
        return;
      end
      ns = resume;
      go_back_pending = 1'b1;
      go_backs++;
    endfunction

    // A PLCW of the session; returns 0 when the rules ignore it. With act_on_flag clear the
    // caller applies a flagged go-back itself, through flag_go_back.
    function bit plcw(mg_seq_t nr, mg_seq_t vr, bit retransmit, bit act_on_flag = 1'b1,
                      output bit flag_due);
      int unsigned acked = seq_ahead(nr, va);
      int unsigned resume = seq_ahead(vr, va);
      if (acked > in_flight() || resume > in_flight() || resume < acked) begin
        ignored_plcws++;
        return 1'b0;
      end
      if (acked > 0) begin
        if (hold && seq_ahead(hold_vr, va) < acked) hold = 1'b0;
        if (seq_ahead(ns, va) < acked) begin
          ns = nr;
          go_back_pending = 1'b0;
        end
        repeat (acked) begin
          link_frame done = outstanding.pop_front();
          released.push_back(done);
          recent.push_back(done);
          if (recent.size() > WINDOW_MAX) void'(recent.pop_front());
        end
        va = nr;
        retransmissions = 0;
      end
      flag_due = retransmit && vr != vs && !(hold && hold_vr == vr);
      if (flag_due && act_on_flag) flag_go_back(vr);
      return 1'b1;
    endfunction

    function void flag_go_back(mg_seq_t vr);
      hold = 1'b1;
      hold_vr = vr;
      go_back(vr);
    endfunction

    function void timeout();
      timeouts++;
      hold = 1'b0;
      go_back(va);
    endfunction
  endclass

  typedef enum int {
    RX_ACCEPT,
    RX_GAP,
    RX_REPEAT,
    RX_OTHER_SESSION
  } seq_verdict_e;

  class arq_receiver_model;
    mg_session_t session;
    mg_seq_t     vr;
    mg_seq_t     nr;
    bit          gap_open;
    bit          flag_pending;
    bit          plcw_requested;
    link_frame   seq_queue      [$];
    int unsigned seq_buffers    [$];
    link_frame   exp_queue      [$];
    int unsigned exp_buffers    [$];
    int          offered_buf;
    int unsigned gaps;
    int unsigned repeats;
    int unsigned rewinds;

    function new();
      reset();
    endfunction

    function void reset();
      session = '0;
      vr = '0;
      nr = '0;
      gap_open = 1'b0;
      flag_pending = 1'b0;
      plcw_requested = 1'b0;
      seq_queue.delete();
      seq_buffers.delete();
      exp_queue.delete();
      exp_buffers.delete();
      offered_buf = -1;
    endfunction

    // A frame record with a good CRC, held in a receive buffer
    function seq_verdict_e take(link_frame frame, int unsigned buf_id);
      if (frame.session != session) return RX_OTHER_SESSION;
      if (frame.ftype == FRAME_EXP) begin
        exp_queue.push_back(frame);
        exp_buffers.push_back(buf_id);
        return RX_ACCEPT;
      end
      if (frame.seq == vr) begin
        seq_queue.push_back(frame);
        seq_buffers.push_back(buf_id);
        vr++;
        gap_open = 1'b0;
        plcw_requested = 1'b1;
        return RX_ACCEPT;
      end
      if (seq_ahead(frame.seq, vr) < SEQ_MOD / 2) begin
        gaps++;
        if (!gap_open) begin
          gap_open = 1'b1;
          flag_pending = 1'b1;
          plcw_requested = 1'b1;
        end
        return RX_GAP;
      end
      repeats++;
      plcw_requested = 1'b1;
      return RX_REPEAT;
    endfunction

    // Frame the delivery must offer next: EXP first
    function link_frame next_offer(output int unsigned buf_id);
      if (exp_queue.size() > 0) begin
        buf_id = exp_buffers[0];
        return exp_queue[0];
      end
      if (seq_queue.size() > 0) begin
        buf_id = seq_buffers[0];
        return seq_queue[0];
      end
      buf_id = 0;
      return null;
    endfunction

    // Drop frame s and every later accepted one
    function void rewind(mg_seq_t bad);
      int unsigned keep = seq_ahead(bad, nr);
      while (seq_queue.size() > keep) begin
        void'(seq_queue.pop_back());
        void'(seq_buffers.pop_back());
      end
      vr = bad;
      gap_open = 1'b0;
      flag_pending = 1'b1;
      plcw_requested = 1'b1;
      rewinds++;
    endfunction

    // Answer of the host for the frame handed over; returns the frame
    function link_frame answer(int unsigned buf_id, bit ok);
      link_frame frame;
      offered_buf = -1;
      if (exp_buffers.size() > 0 && exp_buffers[0] == buf_id) begin
        void'(exp_buffers.pop_front());
        return exp_queue.pop_front();
      end
      if (seq_buffers.size() == 0 || seq_buffers[0] != buf_id) return null;
      frame = seq_queue[0];
      if (ok) begin
        void'(seq_queue.pop_front());
        void'(seq_buffers.pop_front());
        nr++;
        plcw_requested = 1'b1;
      end else begin
        rewind(frame.seq);
      end
      return frame;
    endfunction

    // Double error reported for a buffer; the frame offered or handed over waits for its answer
    function void double_error(int unsigned buf_id);
      if (buf_id == offered_buf) return;
      foreach (exp_buffers[index]) begin
        if (exp_buffers[index] == buf_id) begin
          exp_buffers.delete(index);
          exp_queue.delete(index);
          return;
        end
      end
      foreach (seq_buffers[index]) begin
        if (seq_buffers[index] == buf_id) begin
          rewind(seq_queue[index].seq);
          return;
        end
      end
    endfunction

    function void plcw_timer();
      if (gap_open) flag_pending = 1'b1;
      plcw_requested = 1'b1;
    endfunction

    function logic [CW_W-1:0] capture(logic [ESN0_W-1:0] esn0);
      logic [CW_W-1:0] word = plcw_word(session, nr, vr, flag_pending, esn0);
      plcw_requested = 1'b0;
      flag_pending   = 1'b0;
      return word;
    endfunction
  endclass

  // Frame or control word on its way to the peer
  typedef struct {
    longint unsigned due;
    link_frame       frame;
    logic [CW_W-1:0] word;
  } air_item_t;

  // ---------------------------------------------------------------------------
  // Scoreboard of one direction
  // ---------------------------------------------------------------------------

  class link_scoreboard;
    string       name;
    link_frame   seq_sent      [$];
    link_frame   exp_sent      [$];
    int unsigned seq_delivered;
    int unsigned seq_acked;
    int unsigned exp_delivered;
    int unsigned errors;
    int unsigned printed;

    function new(string direction);
      name = direction;
    endfunction

    function void error(string message);
      if (printed < 20) $display("ERROR: %s scoreboard: %s", name, message);
      printed++;
      errors++;
    endfunction

    // Frames in the order the sending host handed them over
    function void handed_over(link_frame frame);
      if (frame.ftype == FRAME_EXP) exp_sent.push_back(frame);
      else seq_sent.push_back(frame);
    endfunction

    // A frame written to the receiving host's memory
    function void delivered(link_frame frame);
      if (frame.ftype == FRAME_EXP) begin
        foreach (exp_sent[index]) begin
          if (exp_sent[index].same_payload(frame)) begin
            exp_sent.delete(index);
            exp_delivered++;
            return;
          end
        end
        error($sformatf("EXP %s delivered but never sent, or delivered twice", frame.describe()));
        return;
      end
      if (seq_delivered >= seq_sent.size()) begin
        error($sformatf("%s delivered beyond the %0d sent", frame.describe(), seq_sent.size()));
      end else if (!seq_sent[seq_delivered].same(frame)) begin
        error($sformatf(
              "%s delivered where %s was due", frame.describe(), seq_sent[seq_delivered].describe()
              ));
      end
      seq_delivered++;
    endfunction

    // The sender released a SEQ frame as acknowledged
    function void acknowledged(link_frame frame);
      if (seq_acked >= seq_sent.size() || !seq_sent[seq_acked].same(frame)) begin
        error($sformatf("acknowledgment of %s out of order", frame.describe()));
      end else if (seq_acked >= seq_delivered) begin
        error($sformatf("%s acknowledged before it reached host memory", frame.describe()));
      end
      seq_acked++;
    endfunction

    function void summary();
      $display(
          "%s scoreboard: %0d of %0d SEQ delivered, %0d acknowledged, %0d EXP delivered, %0d EXP lost",
          name, seq_delivered, seq_sent.size(), seq_acked, exp_delivered, exp_sent.size());
    endfunction

    // Every SEQ frame must have arrived, unless the session ended with it outstanding
    function void check_complete(bit session_ended);
      if (!session_ended && seq_delivered != seq_sent.size()) begin
        error($sformatf("%0d SEQ frames sent, %0d delivered", seq_sent.size(), seq_delivered));
      end
    endfunction
  endclass

endpackage
