// Go-back-n unit types

package mg_arq_pkg;

  import mg_pkg::*;

  // pending ownership transfer of one buffer
  typedef enum logic [2:0] {
    XOP_NONE     = 3'd0,
    XOP_ACCEPT   = 3'd1,
    XOP_DROP     = 3'd2,
    XOP_RX_FREE  = 3'd3,
    XOP_SEQ_FREE = 3'd4,
    XOP_EXP_FREE = 3'd5
  } xfer_op_e;

  // one SEQ frame held by the sender
  typedef struct packed {
    mg_buf_id_t buf_id;
    mg_len_t    len;
  } seq_entry_t;

  // one SEQ frame accepted by the receiver
  typedef struct packed {
    mg_buf_id_t buf_id;
    mg_len_t    len;
    logic       moved;
  } rx_entry_t;

  // one EXP frame waiting to be sent or delivered (moved: receive only)
  typedef struct packed {
    mg_buf_id_t buf_id;
    mg_len_t    len;
    logic       moved;
    logic       bad;
  } exp_entry_t;

  localparam int unsigned SEQ_SLOTS = IS_SMALL ? 16 : 128;
  localparam int unsigned EXP_SLOTS = BUFS_EXP;
  localparam int unsigned RX_SLOTS = IS_SMALL ? 4 : 16;
  localparam int unsigned RX_SLOT_W = $clog2(RX_SLOTS);
  localparam int unsigned TIMER_W = 24;

  // receive records that can wait for delivery: every receive buffer
  localparam int unsigned RX_EXP_SLOTS = BUFS_RX;

endpackage
