// Session unit types

package mg_mac_pkg;

  import mg_pkg::*;

  typedef enum logic [3:0] {
    MAC_OFF     = 4'd0,
    MAC_QUIET   = 4'd1,
    MAC_HAIL    = 4'd2,
    MAC_LISTEN  = 4'd3,
    MAC_PROPOSE = 4'd4,
    MAC_WAIT    = 4'd5,
    MAC_SWITCH  = 4'd6,
    MAC_RUN     = 4'd7,
    MAC_ENDING  = 4'd8
  } mac_state_e;

  // parameters of a session: caller to responder, responder to caller
  typedef struct packed {
    mg_phy_cfg_t fwd;
    mg_phy_cfg_t rev;
    logic        full_duplex;
    logic        hailing;
  } params_t;

  typedef logic [LINK_ADDR_W-1:0] link_addr_t;

  // code rate controls of CFG_MODE and CFG_ADAPT
  typedef struct packed {
    logic              pin;
    mg_rate_e          pinned;
    logic [ESN0_W-1:0] up_esn0;
    logic [ESN0_W-1:0] down_esn0;
    logic [3:0]        hold_reports;
  } rate_cfg_t;

  // leading fields of a received control word
  typedef struct packed {
    logic [3:0]  kind;
    mg_session_t session;
    logic [1:0]  tag;
    logic [2:0]  part;
  } cw_head_t;

  // a decoded proposal, already in this build's rate divisors
  typedef struct packed {
    mg_session_t session;
    logic [1:0]  tag;
    params_t     params;
    logic        usable;
  } proposal_t;

  // answer a responder sends in its next burst
  typedef enum logic [2:0] {
    ANS_NONE    = 3'd0,
    ANS_REPLY   = 3'd1,
    ANS_WAITING = 3'd2,
    ANS_ACCEPT  = 3'd3,
    ANS_REJECT  = 3'd4
  } answer_e;

  // reject causes
  localparam logic [2:0] REJECT_SESSION = 3'd1;
  localparam logic [2:0] REJECT_PARAMS = 3'd2;

  // airtime of a maximum frame at rate 1/2, microseconds per unit of R
  localparam int unsigned AIRTIME_BPSK = IS_SMALL ? 8856 : 1417;
  localparam int unsigned AIRTIME_QPSK = IS_SMALL ? 4428 : 709;

  // rate divisors of the two builds that give the same symbol rate
  localparam int unsigned SHARED_RATES = 8;
  localparam int unsigned LARGE_STEP = 25;
  localparam int unsigned SMALL_STEP = 4;

  // renegotiation ladder of one direction, level 0 at the top
  localparam int unsigned LEVELS = 8;
  typedef logic [$clog2(LEVELS)-1:0] level_t;

  // Es/N0 codes that BPSK needs less than QPSK, 3 dB
  localparam int unsigned BPSK_OFFSET = 12;

  function automatic logic is_bpsk(mg_mod_e modulation);
    return modulation == MOD_BPSK || modulation == MOD_DBPSK;
  endfunction

  // Thresholds are given for QPSK and taken lower for BPSK, saturated at 0
  function automatic logic [ESN0_W-1:0] threshold(logic [ESN0_W-1:0] code, mg_mod_e modulation);
    if (!is_bpsk(modulation)) return code;
    return (code > ESN0_W'(BPSK_OFFSET)) ? code - ESN0_W'(BPSK_OFFSET) : '0;
  endfunction

  function automatic logic [CW_W-1:0] word(mg_cw_type_e kind, mg_session_t session,
                                           logic [23:0] body);
    return {kind, session, body};
  endfunction

endpackage
