-- Receive acceptance and delivery pipeline, one rule per clock

const
  SEQ_MOD: 8;
  SEQ_START: 5;
  WINDOW: 3;
  FRAMES: 6;
  RX_BUFFERS: 3;
  BEATS: 2;
  UPSETS: 2;

type
  seq_t: 0..SEQ_MOD-1;
  frame_t: 0..FRAMES;
  buffer_t: 0..RX_BUFFERS-1;
  slot_t: 0..RX_BUFFERS;
  beat_t: 0..BEATS;

  owner_t: enum {FREE, QUEUED};
  dma_state_t: enum {DMA_IDLE, DMA_READ, DMA_ANSWER};

  buffer_rec_t: record
    owner: owner_t;
    ghost_frame: frame_t;
    bad: array [0..BEATS-1] of boolean;
    reported: boolean;
  end;

var
  -- mg_arq registers
  vr: frame_t;
  nr: frame_t;
  queue: array [0..RX_BUFFERS-1] of buffer_t;
  handed: boolean;
  gap_open: boolean;
  flag_pending: boolean;
  plcw_req: boolean;

  -- mg_host delivery engine
  dma_state: dma_state_t;
  dma_beat: beat_t;
  dma_ok: boolean;
  buffers: array [buffer_t] of buffer_rec_t;

  -- checking only
  upsets: 0..UPSETS;
  owed_flag: boolean;
  in_host: frame_t;

function seq(f: frame_t): seq_t;
begin
  return (f + SEQ_START) % SEQ_MOD;
end;

function dist(x: seq_t; y: seq_t): seq_t;
begin
  return (x + SEQ_MOD - y) % SEQ_MOD;
end;

function count(): slot_t;
begin
  return vr - nr;
end;

function free_buffer(): slot_t;
begin
  for i: buffer_t do
    if buffers[i].owner = FREE then return i; end;
  end;
  return RX_BUFFERS;
end;

function position(b: buffer_t): slot_t;
begin
  for i: 0..RX_BUFFERS-1 do
    if i < count() then
      if queue[i] = b then return i; end;
    end;
  end;
  return RX_BUFFERS;
end;

function has_bad(b: buffer_t): boolean;
begin
  return exists w: 0..BEATS-1 do buffers[b].bad[w] end;
end;

procedure release(b: buffer_t);
begin
  buffers[b].owner := FREE;
  undefine buffers[b].ghost_frame;
  for w: 0..BEATS-1 do buffers[b].bad[w] := false; end;
  buffers[b].reported := false;
end;

-- Storage upset in a held buffer

ruleset b: buffer_t do
ruleset w: 0..BEATS-1 do
  rule "double error appears"
    upsets > 0 & buffers[b].owner = QUEUED & !buffers[b].bad[w]
  ==>
  begin
    upsets := upsets - 1;
    buffers[b].bad[w] := true;
  end;
end;
end;

-- PLCW timer

rule "PLCW timer"
  !plcw_req
==>
begin
  plcw_req := true;
  if gap_open then
    flag_pending := true;
    owed_flag := true;
  end;
end;

-- mg_host reads the frame it was handed; its answer is ok only if every
-- word it read was free of double errors

rule "delivery engine reads a word"
  dma_state = DMA_READ
==>
begin
  if buffers[queue[0]].bad[dma_beat] then
    dma_ok := false;
    buffers[queue[0]].reported := true;
  end;
  if dma_beat = BEATS - 1 then
    dma_state := DMA_ANSWER;
    undefine dma_beat;
  else
    dma_beat := dma_beat + 1;
  end;
end;

-- One clock of mg_arq, with the inputs it can see in that clock

ruleset arrival: 0..FRAMES do
ruleset scrub: 0..RX_BUFFERS do
ruleset take: boolean do
ruleset answer: boolean do
ruleset host_ready: boolean do
  rule "clock"
    -- the sender keeps every frame it sends within WINDOW of its oldest
    -- unacknowledged one, which is at most N(R)
    (arrival = FRAMES |
      arrival + WINDOW >= vr & arrival < nr + WINDOW &
      free_buffer() < RX_BUFFERS) &
    -- the scrub reports a buffer once under each owner
    (scrub = RX_BUFFERS |
      buffers[scrub].owner = QUEUED & has_bad(scrub) &
      !buffers[scrub].reported) &
    (!take | plcw_req) &
    (!answer | dma_state = DMA_ANSWER) &
    (!host_ready | !handed & count() > 0)
  ==>
  var
    p: slot_t;
    old_vr: frame_t;
    old_nr: frame_t;
    old_count: slot_t;
    popped: boolean;
    next_queue: array [0..RX_BUFFERS-1] of buffer_t;
    n: slot_t;
    rx_buffer: slot_t;
    ahead: seq_t;
    set_flag: boolean;
    set_req: boolean;
  begin
    set_flag := false;
    set_req := false;
    old_vr := vr;
    old_nr := nr;
    old_count := count();
    popped := false;

    -- Scrub report; the frame offered or handed over is left to its answer
    p := RX_BUFFERS;
    if scrub != RX_BUFFERS then
      buffers[scrub].reported := true;
      p := position(scrub);
      if p = 0 & handed then p := RX_BUFFERS; end;
    end;

    -- Answer for the frame handed over
    if answer then
      if dma_ok then
        assert buffers[queue[0]].ghost_frame = in_host "delivered out of order";
        in_host := in_host + 1;
        nr := nr + 1;
        set_req := true;
      else
        -- not delivered: rewind to it
        p := 0;
      end;
      popped := dma_ok;
      handed := false;
      dma_state := DMA_IDLE;
      undefine dma_ok;
    end;

    -- Rewind to the bad frame, dropping it and every later accepted one
    if p != RX_BUFFERS then
      for i: 0..RX_BUFFERS-1 do
        if i >= p & i < old_count then
          release(queue[i]);
        end;
      end;
      vr := old_nr + p;
      gap_open := false;
      set_flag := true;
      set_req := true;
    end;
    if popped then
      release(queue[0]);
    end;

    -- Close up the queue
    undefine next_queue;
    n := 0;
    for i: 0..RX_BUFFERS-1 do
      if i < old_count & (i > 0 | !popped) & (p = RX_BUFFERS | i < p) then
        next_queue[n] := queue[i];
        n := n + 1;
      end;
    end;
    queue := next_queue;
    assert n = count() "queue length differs from V(R) - N(R)";

    -- Hand the head frame to the delivery engine
    if host_ready & !answer & p != 0 then
      handed := true;
      dma_state := DMA_READ;
      dma_beat := 0;
      dma_ok := true;
    end;

    -- Frame record from reassembly, compared with the registered V(R)
    if arrival != FRAMES then
      rx_buffer := free_buffer();
      if p != RX_BUFFERS then
        -- a rewind in the same clock blocks acceptance
        set_req := true;
      elsif seq(arrival) = seq(old_vr) then
        assert arrival = old_vr "accepted frame is not the next one";
        buffers[rx_buffer].owner := QUEUED;
        buffers[rx_buffer].ghost_frame := arrival;
        queue[count()] := rx_buffer;
        vr := vr + 1;
        gap_open := false;
        set_req := true;
      else
        ahead := dist(seq(arrival), seq(old_vr));
        if ahead < SEQ_MOD / 2 then
          assert arrival > old_vr "repeat taken for gap";
          if !gap_open then
            gap_open := true;
            set_flag := true;
          end;
        else
          assert arrival < old_vr "gap taken for repeat";
        end;
        set_req := true;
      end;
    end;

    -- Flag owed to the sender, tracked apart from the registers
    if take & flag_pending then owed_flag := false; end;
    if set_flag then owed_flag := true; end;

    -- PLCW taken by the transmitter this clock; a new request wins
    if set_req then
      plcw_req := true;
    elsif take then
      plcw_req := false;
    end;
    if set_flag then
      flag_pending := true;
    elsif take then
      flag_pending := false;
    end;
  end;
end;
end;
end;
end;
end;

startstate
begin
  vr := 0;
  nr := 0;
  undefine queue;
  handed := false;
  gap_open := false;
  flag_pending := false;
  plcw_req := false;
  dma_state := DMA_IDLE;
  undefine dma_beat;
  undefine dma_ok;
  for b: buffer_t do
    buffers[b].owner := FREE;
    undefine buffers[b].ghost_frame;
    for w: 0..BEATS-1 do buffers[b].bad[w] := false; end;
    buffers[b].reported := false;
  end;
  upsets := UPSETS;
  owed_flag := false;
  in_host := 0;
end;

invariant "N(R) <= V(R) within the window"
  nr <= vr & vr - nr <= WINDOW

invariant "N(R) counts the frames in host memory"
  nr = in_host

invariant "queue holds the accepted frames in order"
  forall i: 0..RX_BUFFERS-1 do
    i >= count() |
    buffers[queue[i]].owner = QUEUED & buffers[queue[i]].ghost_frame = nr + i
  end

invariant "every buffer has one owner"
  forall b: buffer_t do
    (buffers[b].owner = QUEUED) = (position(b) != RX_BUFFERS)
  end

invariant "retransmit flag is not lost"
  !owed_flag | flag_pending

invariant "delivery engine works on the head only"
  handed = (dma_state != DMA_IDLE) & (!handed | count() > 0)

invariant "a frame read with a double error is never delivered"
  dma_state != DMA_ANSWER | dma_ok | has_bad(queue[0])

liveness "every frame reaches the host"
  nr = FRAMES
