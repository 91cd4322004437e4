-- Streamer AXI message protocol

const
  MaxOutstanding: 2;
  BurstBeats: 2;
  MaxResets: 1;

  -- Deliberate faults for the counterexample runs, all false in the product model
  ResetAloneAnyTime: false;
  WWaitsForAwReady: false;

type
  count_t: 0..MaxOutstanding;
  beat_t: 0..BurstBeats - 1;
  resp_t: enum {OKAY, SLVERR};

  beat_msg_t: record
    valid: boolean;
    last: boolean;
    resp: resp_t;
  end;

var
  -- Manager
  enable: boolean;
  ar_valid: boolean;
  reads_open: count_t;
  r_count: beat_t;
  aw_valid: boolean;
  aw_accepted: boolean;
  writes_open: count_t;
  w_owed: count_t;
  w_count: beat_t;
  b_owed: count_t;

  -- Subordinate
  sub_reads: count_t;
  sub_r_count: beat_t;
  sub_aw: count_t;
  sub_w_bursts: count_t;
  sub_w_count: beat_t;
  sub_b: count_t;

  -- Channels, each one beat held until taken
  r_chan: beat_msg_t;
  w_chan: beat_msg_t;
  b_chan: beat_msg_t;

  resets_left: 0..MaxResets;
  sub_w_first: boolean;

procedure clear_manager();
begin
  enable := false;
  ar_valid := false;
  reads_open := 0;
  r_count := 0;
  aw_valid := false;
  aw_accepted := false;
  writes_open := 0;
  w_owed := 0;
  w_count := 0;
  b_owed := 0;
end;

procedure clear_subordinate();
begin
  sub_reads := 0;
  sub_r_count := 0;
  sub_aw := 0;
  sub_w_bursts := 0;
  sub_w_count := 0;
  sub_b := 0;
  undefine r_chan;
  undefine w_chan;
  undefine b_chan;
  r_chan.valid := false;
  w_chan.valid := false;
  b_chan.valid := false;
end;

function manager_idle(): boolean;
begin
  return !enable & !ar_valid & reads_open = 0 & !aw_valid & writes_open = 0
         & w_owed = 0 & b_owed = 0;
end;

ruleset w_first: boolean do
  startstate "reset"
  begin
    clear_manager();
    clear_subordinate();
    resets_left := MaxResets;
    sub_w_first := w_first;
  end;
end;

-- Enable and drain, each at any time
rule "enable" !enable ==> begin
  enable := true;
end;

rule "clear enable" enable ==> begin
  enable := false;
end;

-- Read address
rule "issue AR" enable & !ar_valid & reads_open + 1 <= MaxOutstanding ==> begin
  ar_valid := true;
end;

rule "accept AR" ar_valid & sub_reads < MaxOutstanding ==> begin
  ar_valid := false;
  reads_open := reads_open + 1;
  sub_reads := sub_reads + 1;
end;

-- Read data
ruleset resp: resp_t do
  rule "send R" sub_reads > 0 & !r_chan.valid ==> begin
    r_chan.valid := true;
    r_chan.last := sub_r_count = BurstBeats - 1;
    r_chan.resp := resp;
    if sub_r_count = BurstBeats - 1 then
      sub_r_count := 0;
      sub_reads := sub_reads - 1;
    else
      sub_r_count := sub_r_count + 1;
    end;
  end;
end;

rule "take R" r_chan.valid ==> begin
  assert reads_open > 0 "R beat with no read open";
  assert r_chan.last = (r_count = BurstBeats - 1) "RLAST on the wrong beat";
  if r_count = BurstBeats - 1 then
    r_count := 0;
    reads_open := reads_open - 1;
  else
    r_count := r_count + 1;
  end;
  undefine r_chan;
  r_chan.valid := false;
end;

-- Write address, asserted once its burst is ready in the write buffer
rule "issue AW" enable & !aw_valid & writes_open + 1 <= MaxOutstanding ==> begin
  aw_valid := true;
  aw_accepted := false;
  writes_open := writes_open + 1;
  w_owed := w_owed + 1;
end;

rule "accept AW" aw_valid & sub_aw + sub_b < MaxOutstanding
                  & (!sub_w_first | sub_w_bursts > 0) ==> begin
  aw_valid := false;
  aw_accepted := true;
  if sub_w_bursts > 0 then
    sub_w_bursts := sub_w_bursts - 1;
    sub_b := sub_b + 1;
  else
    sub_aw := sub_aw + 1;
  end;
end;

-- Write data, allowed from the cycle AWVALID is asserted
rule "send W" w_owed > 0 & !w_chan.valid
              & (!WWaitsForAwReady | !aw_valid) ==> begin
  w_chan.valid := true;
  w_chan.last := w_count = BurstBeats - 1;
  if w_count = BurstBeats - 1 then
    w_count := 0;
    w_owed := w_owed - 1;
  else
    w_count := w_count + 1;
  end;
end;

-- A W-first subordinate accepts an AW only after that burst's W data
rule "take W" w_chan.valid & (sub_aw > 0 | sub_w_bursts + sub_b < MaxOutstanding) ==> begin
  assert w_chan.last = (sub_w_count = BurstBeats - 1) "WLAST on the wrong beat";
  if sub_w_count = BurstBeats - 1 then
    sub_w_count := 0;
    if sub_aw > 0 then
      sub_aw := sub_aw - 1;
      sub_b := sub_b + 1;
    else
      sub_w_bursts := sub_w_bursts + 1;
    end;
  else
    sub_w_count := sub_w_count + 1;
  end;
  undefine w_chan;
  w_chan.valid := false;
end;

-- Write response
ruleset resp: resp_t do
  rule "send B" sub_b > 0 & !b_chan.valid ==> begin
    b_chan.valid := true;
    b_chan.resp := resp;
    sub_b := sub_b - 1;
  end;
end;

rule "take B" b_chan.valid ==> begin
  assert writes_open > w_owed "B before its W data";
  writes_open := writes_open - 1;
  undefine b_chan;
  b_chan.valid := false;
end;

-- Resets
rule "reset block and partner" resets_left > 0 ==> begin
  clear_manager();
  clear_subordinate();
  resets_left := resets_left - 1;
end;

rule "reset block alone" resets_left > 0 & (ResetAloneAnyTime | manager_idle()) ==> begin
  clear_manager();
  resets_left := resets_left - 1;
end;

-- Idle means the partner holds nothing of the block, so a reset of the block alone is safe
invariant "idle leaves nothing in flight"
  manager_idle() -> (sub_reads = 0 & sub_aw = 0 & sub_w_bursts = 0 & sub_b = 0
                     & sub_w_count = 0 & !r_chan.valid & !w_chan.valid & !b_chan.valid);

invariant "outstanding bounds"
  reads_open + (ar_valid ? 1 : 0) <= MaxOutstanding & writes_open <= MaxOutstanding;

liveness "drain can always reach idle" manager_idle();
