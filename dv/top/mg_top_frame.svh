// Frame record

class mg_top_frame;
  static int unsigned next_id = 0;

  int unsigned id;
  bit exp;
  int unsigned source;
  byte unsigned payload[];

  // Sender side
  longint unsigned submit_cycle;
  int status = -1;
  longint unsigned complete_cycle;
  bit lost_by_reset;
  bit closed;

  // Receiver side
  int delivered = 0;
  bit skipped;
  int rx_session = -1;
  int rx_seq = -1;
  longint unsigned deliver_cycle;

  function new(bit exp, int unsigned source, int unsigned length);
    id = next_id++;
    this.exp = exp;
    this.source = source;
    payload = new[length];
    foreach (payload[i]) payload[i] = 8'($urandom);
  endfunction

  function int unsigned length();
    return payload.size();
  endfunction

  function int unsigned words();
    return (payload.size() + 7) / 8;
  endfunction

  function string describe();
    return $sformatf("%s frame %0d from %s (%0d bytes)", exp ? "EXP" : "SEQ", id,
                     source == 0 ? "A" : "B", payload.size());
  endfunction

  function bit same_payload(input byte unsigned data[]);
    if (data.size() != payload.size()) return 1'b0;
    foreach (data[i]) if (data[i] != payload[i]) return 1'b0;
    return 1'b1;
  endfunction

  // First differing byte, or -1
  function int first_difference(input byte unsigned data[]);
    int count = data.size() < payload.size() ? data.size() : payload.size();
    for (int i = 0; i < count; i++) if (data[i] != payload[i]) return i;
    return data.size() == payload.size() ? -1 : count;
  endfunction
endclass

// Payload lengths for a test
class mg_top_lengths;
  int unsigned min_length = 1;
  int unsigned max_length = PAYLOAD_BYTES_MAX;
  int unsigned edge_percent = 30;

  // Lengths whose frame (payload plus 12 bytes) ends at or next to a block or size-class edge
  function int unsigned pick();
    int unsigned length;
    if ($urandom_range(99) < edge_percent) begin
      int unsigned blocks = $urandom_range(15);
      int unsigned tails[7] = '{0, 1, 64, 65, 96, 97, 127};
      int signed total = 128 * blocks + tails[$urandom_range(6)] - 12;
      if ($urandom_range(9) == 0) total = $urandom_range(1) ? 1 : PAYLOAD_BYTES_MAX;
      length = total < 1 ? 1 : total;
    end else begin
      length = $urandom_range(max_length, min_length);
    end
    if (length < min_length) length = min_length;
    if (length > max_length) length = max_length;
    return length;
  endfunction
endclass
