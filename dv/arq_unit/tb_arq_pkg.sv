// Shared record of the go-back-n unit test

package tb_arq_pkg;

  import mg_pkg::*;

  // a frame or control word on its way to the other end
  typedef struct {
    bit          is_frame;
    bit          exp;
    mg_seq_t     seq;
    int          session;
    int          tag;
    logic [31:0] word;
    longint      due;
  } air_t;

  // a frame the host will hand over
  typedef struct {
    int tag;
    bit exp;
  } submit_t;

  // What each end has submitted and what reached each host
  class board_t;
    bit got[int];
    int sent[int][$];

    function automatic int sent_key(int side, int session);
      return side * 1000 + session;
    endfunction

    // Append inside the class, because the coverage simulator builds a push
    // onto a queue in an associative array of an object handle as a write to
    // a constant
    function automatic void add_sent(int side, int session, int tag);
      sent[sent_key(side, session)].push_back(tag);
    endfunction

    function automatic int got_key(int side, int tag);
      return side * 1_000_000 + tag;
    endfunction
  endclass

endpackage
