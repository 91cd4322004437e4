-- Streamer record pipeline

const
  Pulses: 4;
  Bursts: 2;
  BinsPerBurst: 2;
  PrefetchSlots: 2;
  WriteSlots: 1;
  MaxWrites: 2;
  TagModulus: 2;

  -- Deliberate faults for the counterexample runs, all false in the product model
  IgnoreFailedWriteMap: false;
  OkayAlwaysClears: false;
  SupersedeIssuedOnly: false;
  NoReadAfterWrite: false;

  -- Leaves only the end-to-end check, to show where a map fault leads
  SkipMapInvariant: false;

type
  pulse_t: 0..Pulses;
  writer_t: -1..Pulses - 1;
  burst_t: 0..Bursts - 1;
  bin_t: 0..Bursts * BinsPerBurst - 1;
  beat_t: 0..BinsPerBurst;
  status_t: enum {HIT, LATE, SKIPPED, STALE, RERR, REINIT};
  fill_t: enum {FILLING, READY, ISSUED};

  read_slot_t: record
    valid: boolean;
    pulse: pulse_t;
    burst: burst_t;
    arrived: beat_t;
    consumed: beat_t;
    rerr: array [0..BinsPerBurst - 1] of boolean;
    writer: writer_t;
    map_bit: boolean;
  end;

  write_slot_t: record
    valid: boolean;
    state: fill_t;
    pulse: pulse_t;
    burst: burst_t;
    filled: beat_t;
    superseded: boolean;
  end;

  write_resp_t: record
    valid: boolean;
    pulse: pulse_t;
    burst: burst_t;
    superseded: boolean;
  end;

var
  -- Pulse sequence and the demodulator side
  reinit: array [pulse_t] of boolean;
  pulse: pulse_t;
  bin: bin_t;
  in_gap: boolean;

  -- Gauge side, one slot behind the request
  wr_valid: boolean;
  wr_pulse: pulse_t;
  wr_bin: bin_t;
  wr_dropping: boolean;

  -- Read side
  rd_pulse: pulse_t;
  rd_burst: burst_t;
  slots: array [0..PrefetchSlots - 1] of read_slot_t;

  -- Write side
  wbuf: array [0..WriteSlots - 1] of write_slot_t;
  bq: array [0..MaxWrites - 1] of write_resp_t;
  resolved: array [burst_t] of writer_t;

  -- Memory and failed-write map
  mem_writer: array [burst_t] of writer_t;
  fw_map: array [burst_t] of boolean;

function tag_matches(writer: writer_t; p: pulse_t): boolean;
begin
  -- Memory never written holds any tag, so treat it as matching
  return writer = -1 | (writer % TagModulus) = ((p + TagModulus - 1) % TagModulus);
end;

function slot_count(): 0..PrefetchSlots;
var n: 0..PrefetchSlots;
begin
  n := 0;
  for i: 0..PrefetchSlots - 1 do
    if slots[i].valid then n := n + 1; end;
  end;
  return n;
end;

function writes_issued(): 0..MaxWrites + WriteSlots;
var n: 0..MaxWrites + WriteSlots;
begin
  n := 0;
  for i: 0..MaxWrites - 1 do
    if bq[i].valid then n := n + 1; end;
  end;
  for i: 0..WriteSlots - 1 do
    if wbuf[i].valid & wbuf[i].state = ISSUED then n := n + 1; end;
  end;
  return n;
end;

-- Every write attempt up to the previous pulse's attempt for burst k is resolved
function prior_resolved(p: pulse_t; k: burst_t): boolean;
begin
  if resolved[k] < p - 1 then return false; end;
  for i: 0..WriteSlots - 1 do
    if wbuf[i].valid & (wbuf[i].pulse < p - 1 | (wbuf[i].pulse = p - 1 & wbuf[i].burst <= k)) then
      return false;
    end;
  end;
  for i: 0..MaxWrites - 1 do
    if bq[i].valid & (bq[i].pulse < p - 1 | (bq[i].pulse = p - 1 & bq[i].burst <= k)) then
      return false;
    end;
  end;
  return true;
end;

procedure pop_slot();
begin
  for i: 0..PrefetchSlots - 2 do
    slots[i] := slots[i + 1];
  end;
  undefine slots[PrefetchSlots - 1];
  slots[PrefetchSlots - 1].valid := false;
end;

procedure resolve(p: pulse_t; k: burst_t);
begin
  if resolved[k] < p then resolved[k] := p; end;
end;

-- Mark every older write of the burst that has not returned its B
procedure supersede(k: burst_t);
begin
  for i: 0..WriteSlots - 1 do
    if wbuf[i].valid & wbuf[i].burst = k & (!SupersedeIssuedOnly | wbuf[i].state = ISSUED) then
      wbuf[i].superseded := true;
    end;
  end;
  for i: 0..MaxWrites - 1 do
    if bq[i].valid & bq[i].burst = k then
      bq[i].superseded := true;
    end;
  end;
end;

-- Gauge delivers the new record of the bin asked one slot earlier
procedure take_record();
var k: burst_t;
    free: -1..WriteSlots - 1;
    open: -1..WriteSlots - 1;
begin
  k := wr_bin / BinsPerBurst;
  if wr_bin % BinsPerBurst = 0 then
    free := -1;
    for i: 0..WriteSlots - 1 do
      if !wbuf[i].valid & free = -1 then free := i; end;
    end;
    if free = -1 then
      wr_dropping := true;
      fw_map[k] := true;
      supersede(k);
      resolve(wr_pulse, k);
    else
      wr_dropping := false;
      wbuf[free].valid := true;
      wbuf[free].state := FILLING;
      wbuf[free].pulse := wr_pulse;
      wbuf[free].burst := k;
      wbuf[free].filled := 0;
      wbuf[free].superseded := false;
    end;
  end;
  if !wr_dropping then
    open := -1;
    for i: 0..WriteSlots - 1 do
      if wbuf[i].valid & wbuf[i].state = FILLING then open := i; end;
    end;
    assert open != -1 "record with no open write burst";
    assert wbuf[open].pulse = wr_pulse & wbuf[open].burst = k "record lands in the wrong burst";
    wbuf[open].filled := wbuf[open].filled + 1;
    if wbuf[open].filled = BinsPerBurst then
      wbuf[open].state := READY;
    end;
  end;
end;

-- Answer the demodulator for the current bin
procedure serve_bin();
var k: burst_t;
    beat: 0..BinsPerBurst - 1;
    head: -1..PrefetchSlots - 1;
    status: status_t;
begin
  k := bin / BinsPerBurst;
  beat := bin % BinsPerBurst;
  if reinit[pulse] then
    status := REINIT;
  else
    -- Find the oldest slot that still has bins to serve
    head := -1;
    for i: 0..PrefetchSlots - 1 do
      if head = -1 & slots[i].valid & slots[i].consumed < BinsPerBurst then head := i; end;
    end;
    if head != -1 then
      assert slots[head].pulse > pulse | (slots[head].pulse = pulse & slots[head].burst >= k)
        "unconsumed slot left behind";
    end;
    if head != -1 & slots[head].pulse = pulse & slots[head].burst = k then
      assert slots[head].consumed = beat "bins of a burst served out of order";
      if slots[head].arrived > beat then
        if slots[head].rerr[beat] then
          status := RERR;
        elsif (slots[head].map_bit & !IgnoreFailedWriteMap) | !tag_matches(slots[head].writer, pulse) then
          status := STALE;
        else
          status := HIT;
          assert slots[head].writer = pulse - 1 "stale record accepted as hit";
        end;
      else
        status := LATE;
      end;
      slots[head].consumed := slots[head].consumed + 1;
      if head = 0 & slots[0].consumed = BinsPerBurst & slots[0].arrived = BinsPerBurst then
        pop_slot();
      end;
    else
      status := SKIPPED;
    end;
  end;
end;

ruleset p1: boolean do
ruleset p2: boolean do
ruleset p3: boolean do
  startstate "enable"
  begin
    for p: pulse_t do reinit[p] := false; end;
    reinit[0] := true;
    reinit[1] := p1;
    reinit[2] := p2;
    reinit[3] := p3;
    pulse := 0;
    bin := 0;
    in_gap := false;
    wr_valid := false;
    undefine wr_pulse;
    undefine wr_bin;
    wr_dropping := false;
    rd_pulse := 0;
    rd_burst := 0;
    for i: 0..PrefetchSlots - 1 do
      undefine slots[i];
      slots[i].valid := false;
    end;
    for i: 0..WriteSlots - 1 do
      undefine wbuf[i];
      wbuf[i].valid := false;
    end;
    for i: 0..MaxWrites - 1 do
      undefine bq[i];
      bq[i].valid := false;
    end;
    for k: burst_t do
      resolved[k] := -1;
      mem_writer[k] := -1;
      fw_map[k] := false;
    end;
  end;
end; end; end;

-- One bin slot: take the previous bin's record, then serve this bin
ruleset gap: boolean do
  rule "bin slot" pulse < Pulses | wr_valid ==> begin
    if wr_valid then take_record(); end;
    wr_valid := false;
    if pulse < Pulses & !in_gap then
      serve_bin();
      wr_valid := true;
      wr_pulse := pulse;
      wr_bin := bin;
      if bin = Bursts * BinsPerBurst - 1 then
        bin := 0;
        pulse := pulse + 1;
        in_gap := gap;
      else
        bin := bin + 1;
      end;
    else
      in_gap := false;
    end;
  end;
end;

-- Move the read pointer past a reinitialized pulse or a burst already being served
rule "skip burst" rd_pulse < Pulses & rd_pulse <= pulse + 1
                  & (reinit[rd_pulse] | rd_pulse < pulse
                     | (rd_pulse = pulse & (rd_burst < bin / BinsPerBurst
                        | (rd_burst = bin / BinsPerBurst & bin % BinsPerBurst != 0)))) ==> begin
  if rd_burst = Bursts - 1 | reinit[rd_pulse] then
    rd_pulse := rd_pulse + 1;
    rd_burst := 0;
  else
    rd_burst := rd_burst + 1;
  end;
end;

-- Issue the next read into a free prefetch slot
rule "issue AR" rd_pulse < Pulses & !reinit[rd_pulse] & rd_pulse <= pulse + 1
                & slot_count() < PrefetchSlots
                & (NoReadAfterWrite | prior_resolved(rd_pulse, rd_burst))
                & (rd_pulse > pulse | (rd_pulse = pulse & (rd_burst > bin / BinsPerBurst
                   | (rd_burst = bin / BinsPerBurst & bin % BinsPerBurst = 0)))) ==>
var n: 0..PrefetchSlots - 1;
begin
  n := slot_count();
  slots[n].valid := true;
  slots[n].pulse := rd_pulse;
  slots[n].burst := rd_burst;
  slots[n].arrived := 0;
  slots[n].consumed := 0;
  for j: 0..BinsPerBurst - 1 do
    slots[n].rerr[j] := false;
  end;
  undefine slots[n].writer;
  slots[n].map_bit := fw_map[rd_burst];
  if rd_burst = Bursts - 1 then
    rd_pulse := rd_pulse + 1;
    rd_burst := 0;
  else
    rd_burst := rd_burst + 1;
  end;
end;

-- Read data, in order, one beat per record
ruleset bad: boolean do
  rule "R beat" exists i: 0..PrefetchSlots - 1 do
                  slots[i].valid & slots[i].arrived < BinsPerBurst end ==>
  var n: -1..PrefetchSlots - 1;
  begin
    n := -1;
    for i: 0..PrefetchSlots - 1 do
      if n = -1 & slots[i].valid & slots[i].arrived < BinsPerBurst then n := i; end;
    end;
    if slots[n].arrived = 0 then
      slots[n].writer := mem_writer[slots[n].burst];
    end;
    slots[n].rerr[slots[n].arrived] := bad;
    slots[n].arrived := slots[n].arrived + 1;

    -- Free a head slot whose bins were all consumed as late
    if slots[0].consumed = BinsPerBurst & slots[0].arrived = BinsPerBurst then
      pop_slot();
    end;
  end;
end;

-- Write address and data, which frees the buffer slot
rule "issue AW" exists i: 0..WriteSlots - 1 do wbuf[i].valid & wbuf[i].state = READY end
                & writes_issued() < MaxWrites ==> begin
  for i: 0..WriteSlots - 1 do
    if wbuf[i].valid & wbuf[i].state = READY then
      wbuf[i].state := ISSUED;
    end;
  end;
end;

rule "W burst accepted" exists i: 0..WriteSlots - 1 do wbuf[i].valid & wbuf[i].state = ISSUED end ==>
var n: -1..MaxWrites - 1;
begin
  n := -1;
  for j: 0..MaxWrites - 1 do
    if n = -1 & !bq[j].valid then n := j; end;
  end;
  assert n != -1 "more writes open than the bound";
  for i: 0..WriteSlots - 1 do
    if wbuf[i].valid & wbuf[i].state = ISSUED then
      bq[n].valid := true;
      bq[n].pulse := wbuf[i].pulse;
      bq[n].burst := wbuf[i].burst;
      bq[n].superseded := wbuf[i].superseded;
      undefine wbuf[i];
      wbuf[i].valid := false;
    end;
  end;
end;

-- Write response for the oldest write
ruleset bad: boolean do
  rule "B" bq[0].valid ==> begin
    if bad then
      fw_map[bq[0].burst] := true;
    else
      mem_writer[bq[0].burst] := bq[0].pulse;
      if !bq[0].superseded | OkayAlwaysClears then
        fw_map[bq[0].burst] := false;
      end;
    end;
    resolve(bq[0].pulse, bq[0].burst);
    for j: 0..MaxWrites - 2 do
      bq[j] := bq[j + 1];
    end;
    undefine bq[MaxWrites - 1];
    bq[MaxWrites - 1].valid := false;
  end;
end;

rule "finished" pulse = Pulses & !wr_valid ==> begin
  in_gap := false;
end;

-- A clear map bit means memory holds the burst's latest resolved write
invariant "clear map bit means memory is current"
  forall k: burst_t do
    SkipMapInvariant | (!fw_map[k] -> (resolved[k] = -1 | mem_writer[k] = resolved[k]))
  end;

invariant "outstanding bounds"
  slot_count() <= PrefetchSlots & writes_issued() <= MaxWrites;

liveness "every write can complete"
  forall i: 0..WriteSlots - 1 do !wbuf[i].valid end & !bq[0].valid;
