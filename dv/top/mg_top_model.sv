// Host-side model of the modem for the testbench self-test

// Frames pass between the two models through this package instead of the air
package mg_top_model_pkg;
  typedef struct {
    bit exp;
    int unsigned seq;
    int unsigned session;
    byte unsigned payload[];
  } air_frame_t;

  air_frame_t air[2][$];

  // Acknowledgments carry the session, so those of a session before a reset are ignored
  int unsigned acks[2][$];
  int unsigned sessions[2];

  // Faults planted on purpose, to show that the scoreboard catches them
  int unsigned fault_duplicate = 0;
  int unsigned fault_corrupt = 0;
  int unsigned fault_ack_unsent = 0;
  int unsigned fault_swap = 0;
  int unsigned faults_done = 0;
endpackage

module mg_top_model
  import mg_pkg::mg_conv_t;
  import mg_pkg::LDD_LANES;
  import mg_pkg::NUM_BUFS;
  import mg_pkg::WINDOW_MAX;
  import mg_pkg::IS_SMALL;
  import mg_top_regs_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        adc_valid_i,
    input  mg_conv_t    adc_i,
    output logic        dac_valid_o,
    output mg_conv_t    dac_o,
    output logic        tx_on_o,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [ 3:0] m_axi_awid_o,
    output logic [47:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    output logic [63:0] m_axi_wdata_o,
    output logic [ 7:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    input  logic        m_axi_bvalid_i,
    output logic        m_axi_bready_o,
    input  logic [ 3:0] m_axi_bid_i,
    input  logic [ 1:0] m_axi_bresp_i,
    output logic        m_axi_arvalid_o,
    input  logic        m_axi_arready_i,
    output logic [ 3:0] m_axi_arid_o,
    output logic [47:0] m_axi_araddr_o,
    output logic [ 7:0] m_axi_arlen_o,
    output logic [ 2:0] m_axi_arsize_o,
    output logic [ 1:0] m_axi_arburst_o,
    input  logic        m_axi_rvalid_i,
    output logic        m_axi_rready_o,
    input  logic [ 3:0] m_axi_rid_i,
    input  logic [63:0] m_axi_rdata_i,
    input  logic [ 1:0] m_axi_rresp_i,
    input  logic        m_axi_rlast_i,
    output logic        irq_o
);
  import mg_top_model_pkg::*;

  string where = $sformatf("%m");
  int unsigned side;
  int unsigned peer;

  // Registers
  logic [31:0] cfg[logic [15:0]];
  logic [31:0] cfg_mask[logic [15:0]];
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic [31:0] counters[NUM_COUNTERS];
  logic [31:0] ring_base_lo[3];
  logic [31:0] ring_base_hi[3];
  logic [31:0] ring_size[3];
  logic [31:0] ring_head[3];
  logic [31:0] ring_tail[3];
  logic [31:0] ring_ctrl[3];
  int unsigned ring_next[3];
  bit active;
  int unsigned session;
  int unsigned next_seq;
  int unsigned clocks_since_reset;

  localparam int SEQ = 0;
  localparam int EXP = 1;
  localparam int RX = 2;

  function automatic int ring_of(logic [15:0] addr);
    if (addr >= SEQ_RING && addr < SEQ_RING + 16'h20) return SEQ;
    if (addr >= EXP_RING && addr < EXP_RING + 16'h20) return EXP;
    if (addr >= RX_RING && addr < RX_RING + 16'h20) return RX;
    return -1;
  endfunction

  function automatic logic [31:0] reg_read(logic [15:0] addr);
    int ring = ring_of(addr);
    if (ring >= 0) begin
      case (addr - (ring == SEQ ? SEQ_RING : ring == EXP ? EXP_RING : RX_RING))
        RING_BASE_LO: return ring_base_lo[ring];
        RING_BASE_HI: return ring_base_hi[ring];
        RING_SIZE: return ring_size[ring];
        RING_HEAD: return ring_head[ring];
        RING_TAIL: return ring_tail[ring];
        RING_CTRL: return ring_ctrl[ring];
        default: return '0;
      endcase
    end
    if (addr >= CNT_EXP_TX && addr < CNT_EXP_TX + 4 * NUM_COUNTERS) return counters[(addr-CNT_EXP_TX)/4];
    if (cfg.exists(addr)) return cfg[addr];
    if (addr >= CFG_FIRST + LIVE_OFFSET && addr <= CFG_LAST + LIVE_OFFSET) return cfg[addr-LIVE_OFFSET];
    case (addr)
      ID: return ID_VALUE;
      BUILD: return {8'(LDD_LANES), 8'(NUM_BUFS), 8'(WINDOW_MAX), 7'h0, IS_SMALL};
      STATUS: return {8'h30, 6'h0, clocks_since_reset > 2048, 9'h0, 4'(session), 2'b00, active, active};
      IRQ_STATUS: return irq_status;
      IRQ_ENABLE: return irq_enable;
      END_CAUSE: return '0;
      default: return '0;
    endcase
  endfunction

  function automatic void reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe);
    int ring = ring_of(addr);
    logic [31:0] old = reg_read(addr);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    if (ring >= 0) begin
      case (addr - (ring == SEQ ? SEQ_RING : ring == EXP ? EXP_RING : RX_RING))
        RING_BASE_LO: if (!ring_ctrl[ring][0]) ring_base_lo[ring] = value;
        RING_BASE_HI: if (!ring_ctrl[ring][0]) ring_base_hi[ring] = value & 32'hFFFF;
        RING_SIZE: if (!ring_ctrl[ring][0]) ring_size[ring] = value & 32'hF;
        RING_HEAD: ring_head[ring] = value;
        RING_CTRL: begin
          if (value[0] && !ring_ctrl[ring][0]) ring_next[ring] = ring_tail[ring];
          ring_ctrl[ring] = value & 32'h1;
        end
        default: ;
      endcase
      return;
    end
    if (cfg.exists(addr)) begin
      cfg[addr] = value & cfg_mask[addr];
      return;
    end
    case (addr)
      CMD: begin
        if (value & CMD_CONNECT && !active) begin
          active = 1'b1;
          sessions[side]++;
          session = sessions[side] % 16;
          next_seq = 0;
          irq_status |= IRQ_SESSION_UP;
        end
        if (value & CMD_CLEAR_COUNTERS) foreach (counters[k]) counters[k] = '0;
      end
      IRQ_STATUS: irq_status &= ~value;
      IRQ_ENABLE: irq_enable = value & IRQ_ALL;
      default: ;
    endcase
  endfunction

  // Register port: one write and one read at a time
  logic [15:0] aw_addr;
  bit aw_have;
  logic [31:0] w_data;
  logic [3:0] w_strobe;
  bit w_have;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mg_top_regs_pkg::reg_reset_t resets[$];
      s_axil_awready_o <= 1'b0;
      s_axil_wready_o <= 1'b0;
      s_axil_bvalid_o <= 1'b0;
      s_axil_bresp_o <= '0;
      s_axil_arready_o <= 1'b0;
      s_axil_rvalid_o <= 1'b0;
      s_axil_rdata_o <= '0;
      s_axil_rresp_o <= '0;
      aw_have = 1'b0;
      w_have = 1'b0;
      cfg.delete();
      cfg_resets(IS_SMALL, resets);
      foreach (resets[i]) begin
        cfg[resets[i].addr] = resets[i].value;
        cfg_mask[resets[i].addr] = resets[i].mask;
      end
      irq_status = '0;
      irq_enable = '0;
      foreach (counters[k]) counters[k] = '0;
      for (int r = 0; r < 3; r++) begin
        ring_base_lo[r] = '0;
        ring_base_hi[r] = '0;
        ring_size[r] = '0;
        ring_head[r] = '0;
        ring_tail[r] = '0;
        ring_ctrl[r] = '0;
        ring_next[r] = 0;
      end
      active = 1'b0;
      clocks_since_reset = 0;
    end else begin
      clocks_since_reset++;
      if (clocks_since_reset >= 2) begin
        // Reads sample before a write of the same clock
        if (s_axil_rvalid_o && s_axil_rready_i) s_axil_rvalid_o <= 1'b0;
        if (s_axil_arvalid_i && s_axil_arready_o) begin
          s_axil_rdata_o <= reg_read(s_axil_araddr_i);
          s_axil_rvalid_o <= 1'b1;
          s_axil_arready_o <= 1'b0;
        end else begin
          s_axil_arready_o <= !s_axil_rvalid_o || s_axil_rready_i;
        end

        if (s_axil_awvalid_i && s_axil_awready_o) begin
          aw_addr = s_axil_awaddr_i;
          aw_have = 1'b1;
        end
        if (s_axil_wvalid_i && s_axil_wready_o) begin
          w_data = s_axil_wdata_i;
          w_strobe = s_axil_wstrb_i;
          w_have = 1'b1;
        end
        if (s_axil_bvalid_o && s_axil_bready_i) s_axil_bvalid_o <= 1'b0;
        if (aw_have && w_have && !s_axil_bvalid_o) begin
          reg_write(aw_addr, w_data, w_strobe);
          aw_have = 1'b0;
          w_have = 1'b0;
          s_axil_bvalid_o <= 1'b1;
        end
        s_axil_awready_o <= !aw_have && !(s_axil_awvalid_i && s_axil_awready_o);
        s_axil_wready_o <= !w_have && !(s_axil_wvalid_i && s_axil_wready_o);

      end
    end
  end

  assign irq_o = (irq_status & irq_enable) != 0;
  assign dac_valid_o = 1'b0;
  assign dac_o = '0;
  assign tx_on_o = 1'b0;

  initial begin
    side = mg_top_pkg::has_text(where, "g_modem[1]") ? 1 : 0;
    peer = 1 - side;
    m_axi_arvalid_o = 1'b0;
    m_axi_awvalid_o = 1'b0;
    m_axi_wvalid_o = 1'b0;
    m_axi_rready_o = 1'b0;
    m_axi_bready_o = 1'b0;
  end

  // DMA, a few bursts at a time
  bit dma_error;

  function automatic longint unsigned ring_addr(int ring, int unsigned index);
    return {ring_base_hi[ring][15:0], ring_base_lo[ring]} + 16 * index;
  endfunction

  function automatic int unsigned burst_beats(longint unsigned addr, int unsigned left);
    int unsigned to_page = (4096 - (addr % 4096)) / 8;
    int unsigned beats = left < 16 ? left : 16;
    return beats < to_page ? beats : to_page;
  endfunction

  // Read words with up to four bursts in flight under IDs 0 to 3
  task automatic dma_read(longint unsigned addr, int unsigned count, ref logic [63:0] data[]);
    longint unsigned starts[$];
    int unsigned lengths[$];
    int unsigned offsets[$];
    int unsigned next_issue = 0;
    int unsigned done = 0;
    int unsigned pending_by_id[4][$];
    int unsigned beat_in[$];
    data = new[count];
    begin
      int unsigned offset = 0;
      while (offset < count) begin
        int unsigned beats = burst_beats(addr + 8 * offset, count - offset);
        starts.push_back(addr + 8 * offset);
        lengths.push_back(beats);
        offsets.push_back(offset);
        beat_in.push_back(0);
        offset += beats;
      end
    end
    m_axi_rready_o <= 1'b1;
    while (done < starts.size()) begin
      if (!m_axi_arvalid_o && next_issue < starts.size() &&
          pending_by_id[next_issue%4].size() == 0) begin
        m_axi_arvalid_o <= 1'b1;
        m_axi_arid_o <= 4'(next_issue % 4);
        m_axi_araddr_o <= 48'(starts[next_issue]);
        m_axi_arlen_o <= 8'(lengths[next_issue] - 1);
        m_axi_arsize_o <= 3'd3;
        m_axi_arburst_o <= 2'b01;
      end
      @(posedge clk_i);
      if (!rst_ni) return;
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        pending_by_id[next_issue%4].push_back(next_issue);
        next_issue++;
        m_axi_arvalid_o <= 1'b0;
      end
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        int unsigned burst = pending_by_id[m_axi_rid_i][0];
        data[offsets[burst]+beat_in[burst]] = m_axi_rdata_i;
        if (m_axi_rresp_i != 0) dma_error = 1'b1;
        beat_in[burst]++;
        if (m_axi_rlast_i) begin
          void'(pending_by_id[m_axi_rid_i].pop_front());
          done++;
        end
      end
    end
    m_axi_rready_o <= 1'b0;
  endtask

  task automatic dma_write(longint unsigned addr, const ref logic [63:0] data[],
                           input logic [7:0] first_strobe, input logic [7:0] last_strobe);
    int unsigned offset = 0;
    while (offset < data.size()) begin
      int unsigned beats = burst_beats(addr + 8 * offset, data.size() - offset);
      m_axi_awvalid_o <= 1'b1;
      m_axi_awid_o <= 4'(side);
      m_axi_awaddr_o <= 48'(addr + 8 * offset);
      m_axi_awlen_o <= 8'(beats - 1);
      m_axi_awsize_o <= 3'd3;
      m_axi_awburst_o <= 2'b01;
      do begin
        @(posedge clk_i);
        if (!rst_ni) return;
      end while (!m_axi_awready_i);
      m_axi_awvalid_o <= 1'b0;
      for (int unsigned b = 0; b < beats; b++) begin
        int unsigned index = offset + b;
        m_axi_wvalid_o <= 1'b1;
        m_axi_wdata_o <= data[index];
        m_axi_wstrb_o <= index == data.size() - 1 ? last_strobe : index == 0 ? first_strobe : 8'hFF;
        m_axi_wlast_o <= b == beats - 1;
        do begin
          @(posedge clk_i);
          if (!rst_ni) return;
        end while (!m_axi_wready_i);
      end
      m_axi_wvalid_o <= 1'b0;
      m_axi_bready_o <= 1'b1;
      do begin
        @(posedge clk_i);
        if (!rst_ni) return;
      end while (!m_axi_bvalid_i);
      if (m_axi_bresp_i != 0) dma_error = 1'b1;
      m_axi_bready_o <= 1'b0;
      offset += beats;
    end
  endtask

  task automatic write_ctrl(int ring, int unsigned index, logic [31:0] ctrl);
    logic [63:0] word[] = new[1];
    word[0] = {32'h0, ctrl};
    dma_write(ring_addr(ring, index) + 8, word, 8'h0F, 8'h0F);
  endtask

  function automatic bit ring_open(int ring);
    return ring_ctrl[ring][0] && !ring_ctrl[ring][8];
  endfunction

  function automatic void stop_ring(int ring, int unsigned cause);
    ring_ctrl[ring][8] = 1'b1;
    ring_ctrl[ring][11:9] = 3'(cause);
    irq_status |= IRQ_DMA_ERROR;
  endfunction

  // Fetch one transmit frame and put it on the air
  task automatic send(int ring);
    logic [63:0] desc[];
    logic [63:0] words[];
    int unsigned index = ring_next[ring];
    air_frame_t frame;
    int unsigned length;
    dma_error = 1'b0;
    dma_read(ring_addr(ring, index), 2, desc);
    if (!rst_ni) return;
    if (dma_error) begin
      stop_ring(ring, RING_CAUSE_READ);
      return;
    end
    if (!desc[1][31]) begin
      stop_ring(ring, RING_CAUSE_NOT_OWNED);
      return;
    end
    length = desc[1][10:0];
    dma_read(desc[0][47:0], (length + 7) / 8, words);
    if (!rst_ni) return;
    if (dma_error) begin
      stop_ring(ring, RING_CAUSE_READ);
      return;
    end
    frame.exp = ring == EXP;
    frame.session = session;
    frame.seq = ring == SEQ ? next_seq : 0;
    frame.payload = new[length];
    foreach (frame.payload[b]) frame.payload[b] = words[b/8][8*(b%8)+:8];
    if (ring == SEQ) next_seq = (next_seq + 1) % 256;
    ring_next[ring] = (index + 1) % (1 << ring_size[ring]);

    // Planted faults
    if (ring == SEQ && fault_corrupt > 0 && length > 0) begin
      fault_corrupt--;
      faults_done++;
      frame.payload[length/2] ^= 8'h40;
    end
    if (ring == SEQ && fault_ack_unsent > 0) begin
      fault_ack_unsent--;
      faults_done++;
      acks[side].push_back(frame.session);
      return;
    end
    air[peer].push_back(frame);
    if (ring == SEQ && fault_duplicate > 0) begin
      fault_duplicate--;
      faults_done++;
      air[peer].push_back(frame);
    end
    if (ring == SEQ && fault_swap > 0 && air[peer].size() >= 2) begin
      air_frame_t last = air[peer].pop_back();
      air_frame_t previous = air[peer].pop_back();
      fault_swap--;
      faults_done++;
      air[peer].push_back(last);
      air[peer].push_back(previous);
    end

    counters[(ring == SEQ ? CNT_SEQ_TX : CNT_EXP_TX) / 4 - CNT_EXP_TX / 4]++;
    counters[(CNT_TOTAL_TX - CNT_EXP_TX) / 4]++;
    if (ring == EXP) begin
      write_ctrl(EXP, index, {1'b0, 2'(TXS_SENT), 13'h0, 5'h0, 11'(length)});
      ring_tail[EXP] = (index + 1) % (1 << ring_size[EXP]);
      irq_status |= IRQ_EXP_DONE;
    end
  endtask

  // Write one received frame into the next receive buffer
  task automatic deliver();
    logic [63:0] desc[];
    logic [63:0] words[];
    air_frame_t frame = air[side][0];
    int unsigned index = ring_next[RX];
    int unsigned length = frame.payload.size();
    dma_error = 1'b0;
    dma_read(ring_addr(RX, index), 2, desc);
    if (!rst_ni) return;
    if (dma_error || !desc[1][31]) begin
      stop_ring(RX, dma_error ? RING_CAUSE_READ : RING_CAUSE_NOT_OWNED);
      return;
    end
    words = new[(length + 7) / 8];
    foreach (words[w]) words[w] = '0;
    foreach (frame.payload[b]) words[b/8][8*(b%8)+:8] = frame.payload[b];
    if (words.size() > 0) dma_write(desc[0][47:0], words, 8'hFF, 8'hFF >> ((8 - length % 8) % 8));
    if (!rst_ni) return;
    if (dma_error) begin
      stop_ring(RX, RING_CAUSE_WRITE);
      return;
    end
    write_ctrl(RX, index, {1'b0, 2'b00, frame.exp, 4'(frame.session), 8'(frame.seq), 5'h0,
                           11'(length)});
    if (!rst_ni) return;
    if (air[side].size() > 0) void'(air[side].pop_front());
    ring_next[RX] = (index + 1) % (1 << ring_size[RX]);
    ring_tail[RX] = ring_next[RX];
    irq_status |= IRQ_RX_DONE;
    counters[((frame.exp ? CNT_EXP_RX_OK : CNT_SEQ_RX_OK) - CNT_EXP_TX) / 4]++;
    counters[(CNT_TOTAL_RX - CNT_EXP_TX) / 4]++;
    if (!frame.exp) acks[peer].push_back(frame.session);
  endtask

  // Acknowledged SEQ descriptors complete in ring order
  task automatic acknowledge();
    int unsigned index = ring_tail[SEQ];
    logic [63:0] desc[];
    int unsigned acked_session = acks[side].pop_front();
    if (index == ring_next[SEQ] || acked_session != session) return;
    dma_read(ring_addr(SEQ, index), 2, desc);
    if (!rst_ni) return;
    write_ctrl(SEQ, index, {1'b0, 2'(TXS_ACKED), 13'h0, 5'h0, desc[1][10:0]});
    ring_tail[SEQ] = (index + 1) % (1 << ring_size[SEQ]);
    irq_status |= IRQ_SEQ_DONE;
  endtask

  always begin
    @(posedge clk_i);
    if (rst_ni && active && clocks_since_reset > 2048) begin
      if (acks[side].size() > 0) acknowledge();
      else if (ring_open(RX) && air[side].size() > 0 && ring_next[RX] != ring_head[RX]) deliver();
      else if (ring_open(EXP) && ring_next[EXP] != ring_head[EXP]) send(EXP);
      else if (ring_open(SEQ) && ring_next[SEQ] != ring_head[SEQ]) send(SEQ);
    end
    if (!rst_ni) begin
      m_axi_arvalid_o <= 1'b0;
      m_axi_awvalid_o <= 1'b0;
      m_axi_wvalid_o <= 1'b0;
      m_axi_rready_o <= 1'b0;
      m_axi_bready_o <= 1'b0;
      air[peer].delete();
      acks[side].delete();
    end
  end
endmodule
