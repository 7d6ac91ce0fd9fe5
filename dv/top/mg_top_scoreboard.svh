// End-to-end scoreboard

// Frames of one service in one direction
class mg_top_stream;
  string name;
  bit exp;
  mg_top_frame sent[$];
  int last = -1;
  int oldest_open = 0;
  int epoch = 0;
  int last_epoch = -1;
  int last_session = -1;
  int last_seq = -1;

  int unsigned delivered = 0;
  int unsigned skipped = 0;
  int unsigned acked = 0;
  int unsigned unconfirmed = 0;
  int unsigned sent_ok = 0;
  int unsigned dropped = 0;
  int unsigned lost = 0;

  function new(string name, bit exp);
    this.name = name;
    this.exp = exp;
  endfunction

  function void submit(mg_top_frame frame);
    frame.submit_cycle = cycle;
    sent.push_back(frame);
  endfunction

  // A closed frame can no longer arrive, and its copy carries the same payload
  function int find(input byte unsigned data[], int from);
    for (int i = from; i < sent.size(); i++) begin
      if (!sent[i].closed && sent[i].same_payload(data)) return i;
    end
    return -1;
  endfunction

  // A frame written into the receiving host's memory
  function void deliver(input byte unsigned data[], int session, int seq);
    int index = find(data, last + 1);
    if (index < 0) begin
      int earlier = find(data, 0);
      if (earlier >= 0 && earlier <= last) begin
        fail($sformatf("%s: %s delivered again (session %0d, N(S) %0d)", name,
                       sent[earlier].describe(), session, seq));
      end else if (last + 1 < sent.size()) begin
        mg_top_frame next = sent[last+1];
        fail($sformatf("%s: %0d bytes delivered that match no frame sent; next expected %s, first difference at byte %0d",
                       name, data.size(), next.describe(), next.first_difference(data)));
      end else begin
        fail($sformatf("%s: %0d bytes delivered with nothing outstanding", name, data.size()));
      end
      return;
    end

    // Frames passed over are lost, which only a session end may excuse
    for (int i = last + 1; i < index; i++) begin
      sent[i].skipped = 1'b1;
      skipped++;
      if (!exp && sent[i].status == TXS_ACKED) begin
        fail($sformatf("%s: %s was acknowledged but the receiver went past it", name,
                       sent[i].describe()));
      end
    end

    if (!exp && index == last + 1 && epoch == last_epoch && session == last_session &&
        seq != (last_seq + 1) % 256) begin
      fail($sformatf("%s: %s arrived as N(S) %0d after %0d in session %0d", name,
                     sent[index].describe(), seq, last_seq, session));
    end
    if (exp && sent[index].status == TXS_DROPPED) begin
      fail($sformatf("%s: %s was reported dropped but was delivered", name, sent[index].describe()));
    end

    sent[index].delivered++;
    sent[index].rx_session = session;
    sent[index].rx_seq = seq;
    sent[index].deliver_cycle = cycle;
    last = index;
    last_epoch = epoch;
    last_session = session;
    last_seq = seq;
    delivered++;
  endfunction

  // A transmit descriptor written back by the sender
  function void complete(mg_top_frame frame, int status);
    if (oldest_open >= sent.size() || sent[oldest_open] != frame) begin
      fail($sformatf("%s: %s completed out of ring order", name, frame.describe()));
    end
    while (oldest_open < sent.size() && (sent[oldest_open] == frame || sent[oldest_open].status != -1)) begin
      oldest_open++;
    end
    frame.status = status;
    frame.complete_cycle = cycle;

    if (exp) begin
      if (status == TXS_SENT) sent_ok++;
      else if (status == TXS_DROPPED) dropped++;
      else fail($sformatf("%s: %s completed with status %0d", name, frame.describe(), status));
      if (status == TXS_DROPPED && frame.delivered > 0) begin
        fail($sformatf("%s: %s delivered but reported dropped", name, frame.describe()));
      end
    end else begin
      if (status == TXS_ACKED) acked++;
      else if (status == TXS_UNCONFIRMED) unconfirmed++;
      else fail($sformatf("%s: %s completed with status %0d", name, frame.describe(), status));
      if (status == TXS_ACKED && frame.skipped) begin
        fail($sformatf("%s: %s acknowledged but the receiver went past it", name, frame.describe()));
      end
    end
  endfunction

  // The sender was reset, so its open descriptors never complete
  function void sender_reset();
    foreach (sent[i]) begin
      if (sent[i].status == -1) begin
        sent[i].status = TXS_UNCONFIRMED;
        sent[i].lost_by_reset = 1'b1;
        lost++;
      end
    end
    oldest_open = sent.size();
    epoch++;
  endfunction

  // The receiver has a new session, so it freed every frame of the old one.
  // Close the unconfirmed frames it never delivered, so that a delivery of
  // their payload is matched to the copy sent again.
  function void receiver_session_up();
    foreach (sent[i]) begin
      if (sent[i].status == TXS_UNCONFIRMED && sent[i].delivered == 0) sent[i].closed = 1'b1;
    end
  endfunction

  function int unsigned open_count();
    return sent.size() - oldest_open;
  endfunction

  // A frame that a sender reset lost is sent again as a copy, and the receiver
  // delivers either one, so a delivery of the payload counts for the copy too
  function bit delivered_before(int index);
    for (int i = 0; i < index; i++) begin
      if (sent[i].lost_by_reset && sent[i].delivered > 0 && sent[i].same_payload(sent[index].payload)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void final_check(bit allow_open);
    int unsigned exp_missing = 0;
    foreach (sent[i]) begin
      mg_top_frame frame = sent[i];
      if (frame.status == -1 && !allow_open) begin
        fail($sformatf("%s: %s never completed", name, frame.describe()));
      end
      if (!exp && frame.status == TXS_ACKED && frame.delivered == 0 && !delivered_before(i)) begin
        fail($sformatf("%s: %s acknowledged but never delivered", name, frame.describe()));
      end
      if (exp && frame.status == TXS_SENT && frame.delivered == 0) exp_missing++;
    end
    if (exp_missing > 0) note($sformatf("%s: %0d sent frames never arrived", name, exp_missing));
  endfunction

  function string summary();
    if (exp) begin
      return $sformatf("%s %5d sent %5d delivered %5d reported sent %5d dropped %5d passed over",
                       pad(name, 10), sent.size(), delivered, sent_ok, dropped, skipped);
    end
    return $sformatf("%s %5d sent %5d delivered %5d acknowledged %5d unconfirmed %5d passed over %5d lost in reset",
                     pad(name, 10), sent.size(), delivered, acked, unconfirmed, skipped, lost);
  endfunction
endclass

// Extra checks that follow every event the scoreboard sees
virtual class mg_top_observer;
  pure virtual function void submitted(mg_top_frame frame);
  pure virtual function void completed(mg_top_frame frame, int status);
  pure virtual function void delivered(int unsigned receiver, bit exp, const ref byte unsigned data[],
                                       input int session, int seq);
  pure virtual function void epoch();
endclass

class mg_top_scoreboard;
  // Stream [source][exp]
  mg_top_stream streams[2][2];
  longint unsigned last_progress = 0;
  mg_top_observer observers[$];

  function new();
    string names[2] = '{"A to B", "B to A"};
    for (int s = 0; s < 2; s++) begin
      streams[s][0] = new({names[s], " SEQ"}, 1'b0);
      streams[s][1] = new({names[s], " EXP"}, 1'b1);
    end
  endfunction

  function void submit(mg_top_frame frame);
    streams[frame.source][frame.exp].submit(frame);
    foreach (observers[i]) observers[i].submitted(frame);
  endfunction

  function void complete(mg_top_frame frame, int status);
    streams[frame.source][frame.exp].complete(frame, status);
    foreach (observers[i]) observers[i].completed(frame, status);
    last_progress = cycle;
  endfunction

  // Receiver is the other modem, so the source is the peer
  function void deliver(int unsigned receiver, bit exp, input byte unsigned data[], int session,
                        int seq);
    streams[1-receiver][exp].deliver(data, session, seq);
    foreach (observers[i]) observers[i].delivered(receiver, exp, data, session, seq);
    last_progress = cycle;
  endfunction

  // A reset or session change starts a new stretch of sequence numbers
  function void new_epoch();
    for (int s = 0; s < 2; s++) begin
      streams[s][0].epoch++;
      streams[s][1].epoch++;
    end
    foreach (observers[i]) observers[i].epoch();
  endfunction

  function void receiver_session_up(int unsigned receiver);
    streams[1-receiver][0].receiver_session_up();
    streams[1-receiver][1].receiver_session_up();
  endfunction

  function void sender_reset(int unsigned source);
    streams[source][0].sender_reset();
    streams[source][1].sender_reset();
    new_epoch();
    last_progress = cycle;
  endfunction

  function int unsigned open_count();
    int unsigned count = 0;
    for (int s = 0; s < 2; s++) count += streams[s][0].open_count() + streams[s][1].open_count();
    return count;
  endfunction

  function void final_check(bit allow_open = 1'b0);
    for (int s = 0; s < 2; s++) begin
      streams[s][0].final_check(allow_open);
      streams[s][1].final_check(allow_open);
    end
  endfunction

  function void report();
    for (int s = 0; s < 2; s++) begin
      note(streams[s][0].summary());
      note(streams[s][1].summary());
    end
  endfunction
endclass
