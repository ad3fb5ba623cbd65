-- Checkpoint protocol between writeback, journal, drain, store buffer and one device.

const
  PROG_LEN: 8;       -- instructions in the program
  CLOSE_AT: 2;       -- commits per interval (64 in the RTL)
  JOURNAL_SIZE: 3;
  SB_SIZE: 3;
  NUM_REGS: 2;
  CHAN_SIZE: 2;      -- release and discard messages in flight
  MAX_FAULTS: 2;     -- rollback requests plus journal double-bit errors

type
  pos_t: 0..PROG_LEN;
  inst_t: 0..PROG_LEN-1;
  val_t: -1..PROG_LEN-1;     -- position of the writer, -1 for the reset value
  reg_t: 0..NUM_REGS-1;
  seq_t: 0..1;
  kind_t: enum { ALU, STORE, DEV_STORE, DEV_LOAD };
  jcount_t: 0..JOURNAL_SIZE;
  jidx_t: 0..JOURNAL_SIZE-1;
  sbcount_t: 0..SB_SIZE;
  sbidx_t: 0..SB_SIZE-1;
  ccount_t: 0..CHAN_SIZE;
  cidx_t: 0..CHAN_SIZE-1;
  count_t: 0..CLOSE_AT;
  issue_t: 0..2;

  entry_t: record
    has_reg: boolean;
    reg: reg_t;
    val: val_t;
    last: boolean;     -- end flag
    dev: boolean;      -- reserved device load slot
    filled: boolean;
    corrupt: boolean;  -- double-bit error
  end;

  store_t: record
    pos: inst_t;
    seq: seq_t;
    dev: boolean;
    released: boolean;
  end;

  msg_kind_t: enum { RELEASE, DISCARD };
  msg_t: record
    kind: msg_kind_t;
    seq: seq_t;
  end;

var
  -- PROGRAM
  dev_load_pos: inst_t;
  dev_store_pos: inst_t;

  -- WRITEBACK AND REGISTER FILE
  pc: pos_t;
  rf: array [reg_t] of val_t;
  dev_load_busy: boolean;     -- device load issued, data not returned
  scoreboard: boolean;        -- device load register held until its entry drains

  -- INTERVALS
  open_seq: seq_t;
  open_count: count_t;
  owed_close: boolean;
  closed_pending: boolean;
  closed_seq: seq_t;
  closed_dev: boolean;
  closed_pc: pos_t;
  committed_pc: pos_t;

  -- JOURNAL AND BANK
  journal: array [jidx_t] of entry_t;
  journal_count: jcount_t;
  bank: array [reg_t] of val_t;
  pend_val: array [reg_t] of val_t;
  pend: array [reg_t] of boolean;

  -- STORE BUFFER AND CHANNEL
  sb: array [sbidx_t] of store_t;
  sb_count: sbcount_t;
  chan: array [cidx_t] of msg_t;
  chan_count: ccount_t;

  -- CHECKS
  faults: 0..MAX_FAULTS;
  store_issues: array [inst_t] of issue_t;
  dev_load_issues: issue_t;

function kind_of(p: inst_t): kind_t;
begin
  if p = dev_load_pos then return DEV_LOAD; endif;
  if p = dev_store_pos then return DEV_STORE; endif;
  if p % 2 = 0 then return ALU; endif;
  return STORE;
end;

function writes(p: inst_t; r: reg_t): boolean;
begin
  return (kind_of(p) = ALU | kind_of(p) = DEV_LOAD) & (p / 2) % NUM_REGS = r;
end;

-- Value of r after every instruction before position limit
function golden(r: reg_t; limit: pos_t): val_t;
var v: val_t;
begin
  v := -1;
  for p: inst_t do
    if p < limit & writes(p, r) then v := p; endif;
  endfor;
  return v;
end;

procedure send(kind: msg_kind_t; seq: seq_t);
begin
  if chan_count = CHAN_SIZE then error "store buffer channel overflow"; endif;
  chan[chan_count].kind := kind;
  chan[chan_count].seq := seq;
  chan_count := chan_count + 1;
end;

procedure push_entry(has_reg: boolean; r: reg_t; v: val_t; last: boolean; dev: boolean);
begin
  assert journal_count < JOURNAL_SIZE "journal overflow";
  undefine journal[journal_count];
  journal[journal_count].has_reg := has_reg;
  if has_reg then
    journal[journal_count].reg := r;
    journal[journal_count].val := v;
  endif;
  journal[journal_count].last := last;
  journal[journal_count].dev := dev;
  journal[journal_count].filled := !dev;
  journal[journal_count].corrupt := false;
  journal_count := journal_count + 1;
end;

procedure pop_entry();
begin
  for i: jidx_t do
    if i + 1 < journal_count then journal[i] := journal[i + 1]; endif;
  endfor;
  journal_count := journal_count - 1;
  undefine journal[journal_count];
end;

procedure close_open(at_pc: pos_t; dev: boolean);
begin
  closed_pending := true;
  closed_seq := open_seq;
  closed_dev := dev;
  closed_pc := at_pc;
  open_seq := 1 - open_seq;
  open_count := 0;
  owed_close := false;
end;

-- Rollback to the committed interval, or to the closed interval of an issued device load
procedure rollback();
var target: pos_t; keep: boolean;
begin
  keep := closed_pending & closed_dev;
  if keep then target := closed_pc; else target := committed_pc; endif;

  if keep then
    assert journal_count >= 1 & journal[0].dev "device load slot is not at the journal head";
    for i: jidx_t do
      if i >= 1 then undefine journal[i]; endif;
    endfor;
    journal_count := 1;
  else
    undefine journal;
    journal_count := 0;
    closed_pending := false;
    undefine closed_seq;
    undefine closed_pc;
    closed_dev := false;
  endif;

  for r: reg_t do
    pend[r] := false;
    undefine pend_val[r];
  endfor;
  open_count := 0;
  owed_close := false;
  send(DISCARD, 0);

  -- register copy, skipping the register of a device load still in flight
  for r: reg_t do
    if !(keep & scoreboard & writes(dev_load_pos, r)) then
      rf[r] := bank[r];
    endif;
  endfor;
  for r: reg_t do
    if !(keep & scoreboard & writes(dev_load_pos, r)) then
      assert rf[r] = golden(r, target) "restored register differs from the target snapshot";
    endif;
  endfor;
  pc := target;
end;

-- Commit of the instruction at pc
procedure commit(kind: kind_t);
var closes: boolean; r: reg_t; has_reg: boolean; need_entry: boolean;
begin
  closes := open_count + 1 >= CLOSE_AT | kind = DEV_STORE | kind = DEV_LOAD | sb_count = SB_SIZE;
  has_reg := kind = ALU | kind = DEV_LOAD;
  r := (pc / 2) % NUM_REGS;

  if kind = DEV_LOAD then
    assert !closed_pending & open_count = 0 & journal_count = 0 "device load issued while not quiesced";
    push_entry(true, r, pc, true, true);
    dev_load_issues := dev_load_issues + 1;
    dev_load_busy := true;
    scoreboard := true;
    close_open(pc + 1, true);
  else
    need_entry := has_reg | (closes & !closed_pending);
    if need_entry then
      push_entry(has_reg, r, pc, closes & !closed_pending, false);
    endif;
    if kind = ALU then rf[r] := pc; endif;
    if kind = STORE | kind = DEV_STORE then
      sb[sb_count].pos := pc;
      sb[sb_count].seq := open_seq;
      sb[sb_count].dev := kind = DEV_STORE;
      sb[sb_count].released := false;
      sb_count := sb_count + 1;
    endif;
    if closes & !closed_pending then
      close_open(pc + 1, false);
    else
      if open_count < CLOSE_AT then open_count := open_count + 1; endif;
      if closes then owed_close := true; endif;
    endif;
  endif;
  pc := pc + 1;
end;

ruleset load_at: inst_t; store_at: inst_t do
  startstate "reset"
    dev_load_pos := load_at;
    dev_store_pos := store_at;
    pc := 0;
    for r: reg_t do
      rf[r] := -1;
      bank[r] := -1;
      pend[r] := false;
      undefine pend_val[r];
    endfor;
    dev_load_busy := false;
    scoreboard := false;
    open_seq := 0;
    open_count := 0;
    owed_close := false;
    closed_pending := false;
    undefine closed_seq;
    closed_dev := false;
    undefine closed_pc;
    committed_pc := 0;
    undefine journal;
    journal_count := 0;
    undefine sb;
    sb_count := 0;
    undefine chan;
    chan_count := 0;
    faults := 0;
    for p: inst_t do store_issues[p] := 0; endfor;
    dev_load_issues := 0;
  endstartstate;
endruleset;

-- WRITEBACK
-- Release and discard take effect before the next commit, as they do in the
-- same clock edge in the RTL. With one-bit sequence numbers a delayed release
-- would free stores of the next interval that reuses the number.
rule "commit"
  pc < PROG_LEN & chan_count = 0 & dev_load_pos != dev_store_pos & journal_count < JOURNAL_SIZE
  & !(scoreboard & writes(pc, (dev_load_pos / 2) % NUM_REGS))
  & (kind_of(pc) != STORE | sb_count < SB_SIZE)
  & (kind_of(pc) != DEV_STORE | sb_count < SB_SIZE)
  & (kind_of(pc) != DEV_LOAD
     | (!closed_pending & open_count = 0 & !dev_load_busy
        & forall i: sbidx_t do i >= sb_count | !sb[i].dev endforall))
==>
  commit(kind_of(pc));
endrule;

rule "rollback request"
  pc < PROG_LEN & chan_count = 0 & faults < MAX_FAULTS & dev_load_pos != dev_store_pos
==>
  faults := faults + 1;
  rollback();
endrule;

-- INTERVAL CLOSE WITHOUT A COMMIT
-- A device load waiting in W, a full store buffer, an owed close or the end of
-- the program closes the open interval with a bare end marker.
rule "bare end marker"
  !closed_pending & journal_count < JOURNAL_SIZE
  & (open_count > 0 | owed_close)
  & (owed_close | open_count >= CLOSE_AT | sb_count = SB_SIZE | pc = PROG_LEN
     | (pc < PROG_LEN & kind_of(pc) = DEV_LOAD))
==>
  push_entry(false, 0, -1, true, false);
  close_open(pc, false);
endrule;

-- DRAIN
rule "drain"
  journal_count > 0 & journal[0].filled
==>
  if journal[0].corrupt then
    if journal[0].dev then error "device load entry lost"; endif;
    rollback();
  else
    if journal[0].has_reg then
      pend[journal[0].reg] := true;
      pend_val[journal[0].reg] := journal[0].val;
    endif;
    if journal[0].last then
      if !closed_pending then error "end flag without a closed interval"; endif;
      for r: reg_t do
        if pend[r] then
          bank[r] := pend_val[r];
          pend[r] := false;
          undefine pend_val[r];
        endif;
      endfor;
      committed_pc := closed_pc;
      for r: reg_t do
        assert bank[r] = golden(r, committed_pc) "committed bank differs from its snapshot";
      endfor;
      if closed_dev then scoreboard := false; endif;
      send(RELEASE, closed_seq);
      closed_pending := false;
      undefine closed_seq;
      undefine closed_pc;
      closed_dev := false;
    endif;
    pop_entry();
  endif;
endrule;

rule "journal double-bit error"
  journal_count > 0 & journal[0].filled & !journal[0].dev & !journal[0].corrupt
  & faults < MAX_FAULTS
==>
  faults := faults + 1;
  journal[0].corrupt := true;
endrule;

-- DEVICE
rule "device load return"
  dev_load_busy
==>
  if !(journal_count > 0 & journal[0].dev & !journal[0].filled) then
    error "load data without a reserved slot";
  endif;
  journal[0].filled := true;
  rf[journal[0].reg] := journal[0].val;
  dev_load_busy := false;
endrule;

-- STORE BUFFER
rule "store buffer message"
  chan_count > 0
==>
var kept: sbcount_t;
begin
  if chan[0].kind = RELEASE then
    for i: sbidx_t do
      if i < sb_count & sb[i].seq = chan[0].seq & !sb[i].released then
        sb[i].released := true;
      endif;
    endfor;
  else
    -- released entries form the oldest part of the buffer
    for i: sbidx_t do
      if i + 1 < sb_count & !sb[i].released & sb[i + 1].released then
        error "released store behind a store not yet released";
      endif;
    endfor;
    for i: sbidx_t do
      if i < sb_count & !sb[i].released then
        undefine sb[i];
      endif;
    endfor;
    kept := 0;
    for i: sbidx_t do
      if i < sb_count & !isundefined(sb[i].pos) then kept := kept + 1; endif;
    endfor;
    sb_count := kept;
  endif;
  for i: cidx_t do
    if i + 1 < chan_count then chan[i] := chan[i + 1]; endif;
  endfor;
  chan_count := chan_count - 1;
  undefine chan[chan_count];
endrule;

rule "store buffer issue"
  sb_count > 0 & sb[0].released & !(sb[0].dev & dev_load_busy)
==>
  if sb[0].pos >= committed_pc then error "store left before its interval committed"; endif;
  if store_issues[sb[0].pos] = 2 then error "store issued three times"; endif;
  store_issues[sb[0].pos] := store_issues[sb[0].pos] + 1;
  for i: sbidx_t do
    if i + 1 < sb_count then sb[i] := sb[i + 1]; endif;
  endfor;
  sb_count := sb_count - 1;
  undefine sb[sb_count];
endrule;

rule "finished"
  (pc = PROG_LEN & journal_count = 0 & sb_count = 0 & chan_count = 0 & !closed_pending
   & open_count = 0 & !owed_close)
  | dev_load_pos = dev_store_pos
==>
endrule;

-- CHECKS
invariant "every store and device access issued at most once"
  (forall p: inst_t do store_issues[p] <= 1 endforall) & dev_load_issues <= 1;

invariant "every device access issued exactly once at the end"
  dev_load_pos = dev_store_pos
  | !(pc = PROG_LEN & journal_count = 0 & sb_count = 0 & chan_count = 0 & !closed_pending
      & open_count = 0)
  | (dev_load_issues = 1 & store_issues[dev_store_pos] = 1
     & forall r: reg_t do rf[r] = golden(r, PROG_LEN) endforall);

invariant "a closed interval has its end entry in the journal"
  !closed_pending | journal_count > 0;
