// Link counters

`include "mg_assert.svh"

module mg_host_counters
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  mg_ldd_evt_t                 ldd_evt_i,
    input  mg_dmp_evt_t                 dmp_evt_i,
    input  mg_cs_evt_t                  cs_evt_i,
    input  mg_arq_evt_t                 arq_evt_i,
    input  logic                        mac_upset_i,
    input  mg_buf_evt_t                 buf_evt_i,
    input  mg_tx_evt_t                  tx_evt_i,
    input  mg_trk_evt_t                 trk_evt_i,
    input  logic        [          5:0] parity_errors_i,
    input  logic                        rd_valid_i,
    input  logic        [CNT_IDX_W-1:0] rd_index_i,
    output logic        [         31:0] rd_data_o
);

  localparam int unsigned STEP_W = 6;

  mg_ldd_evt_t ldd_q;
  mg_dmp_evt_t dmp_q;
  mg_cs_evt_t cs_q;
  mg_arq_evt_t arq_q;
  logic mac_upset_q;
  mg_buf_evt_t buf_q;
  mg_tx_evt_t tx_q;
  mg_trk_evt_t trk_q;
  logic [5:0] parity_q;

  // Register the events where they enter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldd_q       <= '0;
      dmp_q       <= '0;
      cs_q        <= '0;
      arq_q       <= '0;
      mac_upset_q <= 1'b0;
      buf_q       <= '0;
      tx_q        <= '0;
      trk_q       <= '0;
      parity_q    <= '0;
    end else begin
      ldd_q       <= ldd_evt_i;
      dmp_q       <= dmp_evt_i;
      cs_q        <= cs_evt_i;
      arq_q       <= arq_evt_i;
      mac_upset_q <= mac_upset_i;
      buf_q       <= buf_evt_i;
      tx_q        <= tx_evt_i;
      trk_q       <= trk_evt_i;
      parity_q    <= parity_errors_i;
    end
  end

  // Step of every counter, in address order
  logic [COUNTERS-1:0][STEP_W-1:0] step;

  always_comb begin
    step[cnt_index(REG_CNT_EXP_TX)] = STEP_W'(arq_q.exp_tx);
    step[cnt_index(REG_CNT_SEQ_TX)] = STEP_W'(arq_q.seq_tx);
    step[cnt_index(REG_CNT_SEQ_RETX)] = STEP_W'(arq_q.seq_retx);
    step[cnt_index(REG_CNT_TOTAL_TX)] = STEP_W'(arq_q.exp_tx) + STEP_W'(arq_q.seq_tx) +
        STEP_W'(arq_q.seq_retx);
    step[cnt_index(REG_CNT_EXP_RX_OK)] = STEP_W'(arq_q.exp_rx_ok);
    step[cnt_index(REG_CNT_SEQ_RX_OK)] = STEP_W'(arq_q.seq_rx_ok);
    step[cnt_index(REG_CNT_SEQ_RX_GAP)] = STEP_W'(arq_q.seq_rx_gap);
    step[cnt_index(REG_CNT_SEQ_RX_REP)] = STEP_W'(arq_q.seq_rx_rep);
    step[cnt_index(REG_CNT_TOTAL_RX)] = STEP_W'(cs_q.rx_frame_ok);
    step[cnt_index(REG_CNT_PLCW_TX)] = STEP_W'(arq_q.plcw_tx);
    step[cnt_index(REG_CNT_PLCW_RX)] = STEP_W'(arq_q.plcw_rx);
    step[cnt_index(REG_CNT_BLK_OK)] = STEP_W'(ldd_q.blk_ok);
    step[cnt_index(REG_CNT_BLK_UNCORRECTABLE)] = STEP_W'(ldd_q.blk_uncorrectable);
    step[cnt_index(REG_CNT_BLK_DROPPED_BUSY)] = STEP_W'(ldd_q.blk_dropped_busy);
    step[cnt_index(REG_CNT_HDR_BAD)] = STEP_W'(dmp_q.hdr_bad);
    step[cnt_index(REG_CNT_CRC_ERROR)] = STEP_W'(cs_q.rx_crc_error);
    step[cnt_index(REG_CNT_LEN_ERROR)] = STEP_W'(cs_q.rx_len_error);
    step[cnt_index(REG_CNT_PARTIAL_DROP)] = STEP_W'(cs_q.rx_partial_drop);
    step[cnt_index(REG_CNT_CTRL_BAD)] = STEP_W'(cs_q.rx_ctrl_bad);
    step[cnt_index(REG_CNT_NO_BUFFER)] = STEP_W'(cs_q.rx_no_buffer);
    step[cnt_index(REG_CNT_ADDR_MISMATCH)] = STEP_W'(cs_q.rx_addr_mismatch);
    step[cnt_index(REG_CNT_SEC)] = STEP_W'(ldd_q.sec_corrected) + STEP_W'(buf_q.sec_corrected) +
        STEP_W'(tx_q.cw_sec);
    step[cnt_index(REG_CNT_DED)] = STEP_W'(ldd_q.ded_detected) + STEP_W'(buf_q.ded_detected) +
        STEP_W'(tx_q.cw_abort);
    step[cnt_index(REG_CNT_TX_ABORT)] = STEP_W'(cs_q.tx_frame_abort);
    step[cnt_index(REG_CNT_GO_BACK)] = STEP_W'(arq_q.go_back);
    step[cnt_index(REG_CNT_TIMEOUT)] = STEP_W'(arq_q.timeout);
    step[cnt_index(REG_CNT_MARKER_LOST)] = STEP_W'(dmp_q.marker_lost);
    step[cnt_index(REG_CNT_PARITY)] = parity_q;
    step[cnt_index(REG_CNT_LOSS_OF_LOCK)] = STEP_W'(trk_q.loss);
    step[cnt_index(REG_CNT_CYCLE_SLIP)] = STEP_W'(trk_q.slip) + STEP_W'(dmp_q.slip);
    step[cnt_index(REG_CNT_TMR_UPSET)] = STEP_W'(arq_q.tmr_upset) + STEP_W'(mac_upset_q);
  end

  // Count, wrapping at 32 bits
  logic [COUNTERS-1:0][31:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        count_q[k] <= count_q[k] + 32'(step[k]);
      end
    end
  end

  // Register read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_o <= '0;
    end else if (rd_valid_i) begin
      rd_data_o <= (rd_index_i < CNT_IDX_W'(COUNTERS)) ? count_q[rd_index_i] : '0;
    end
  end

  logic unused_evt;
  assign unused_evt = ^{dmp_q.hdr_ok, dmp_q.marker_lock, cs_q.rx_ctrl_ok, cs_q.tx_frame_done,
                        cs_q.tx_ctrl_blk, buf_q.alloc_refused, buf_q.xfer_refused, tx_q.blk_start,
                        tx_q.blk_done, tx_q.idle_sent, tx_q.burst_start, tx_q.burst_end};

  `MG_ASSERT_KNOWN(events_known, {ldd_evt_i, dmp_evt_i, cs_evt_i, arq_evt_i, mac_upset_i,
                                  buf_evt_i, tx_evt_i, trk_evt_i}, clk_i, rst_ni)

endmodule
