-- W stage and checkpoint unit, one rule firing per clock cycle.

const
  PROG_LEN: 8;
  CLOSE_AT: 2;        -- commits per interval (64 in the RTL)
  JOURNAL_SIZE: 3;    -- 8 in the RTL
  SB_SIZE: 3;         -- 16 in the RTL
  NUM_REGS: 2;        -- architectural registers 1..NUM_REGS, 0 means no write
  MAX_FAULTS: 2;      -- rollback requests plus journal double-bit errors
  MAX_LATENCY: 3;     -- device load return, cycles after issue
  STUCK_LIMIT: 12;    -- cycles W may wait with an instruction

type
  pos_t: 0..PROG_LEN;
  inst_t: 0..PROG_LEN-1;
  val_t: -1..PROG_LEN-1;
  reg_t: 1..NUM_REGS;
  rsel_t: 0..NUM_REGS;
  seq_t: 0..1;
  kind_t: enum { ALU, STORE, DEV_STORE, DEV_LOAD };
  jcount_t: 0..JOURNAL_SIZE;
  jidx_t: 0..JOURNAL_SIZE-1;
  sbcount_t: 0..SB_SIZE;
  sbidx_t: 0..SB_SIZE-1;
  count_t: 0..CLOSE_AT;
  restore_t: 0..NUM_REGS;
  issue_t: 0..2;

  entry_t: record
    reg: rsel_t;
    val: val_t;
    last: boolean;
    dev: boolean;
    filled: boolean;
    corrupt: boolean;
  end;

  store_t: record
    pos: inst_t;
    seq: seq_t;
    dev: boolean;
    released: boolean;
  end;

var
  dev_load_pos: inst_t;
  dev_store_pos: inst_t;

  -- ARCHITECTURAL STATE SEEN BY THE CHECKPOINT UNIT
  pc: pos_t;                        -- registered, the arch_state of the RTL
  rf: array [reg_t] of val_t;

  -- INTERVALS
  open_seq: seq_t;
  open_count: count_t;
  owed_close: boolean;
  closed_pending: boolean;
  closed_seq: seq_t;
  closed_dev: boolean;
  capture: boolean;                 -- snapshot of the closed interval is taken this cycle
  pending_pc: pos_t;
  committed_pc: pos_t;

  -- JOURNAL, BANK AND DEVICE SLOT
  journal: array [jidx_t] of entry_t;
  journal_count: jcount_t;
  bank: array [reg_t] of val_t;     -- committed bank word
  shadow: array [reg_t] of val_t;   -- other bank word
  pend: array [reg_t] of boolean;
  dev_slot: boolean;                -- reserved slot not yet applied to the bank
  dev_wait: boolean;                -- reserved slot not yet filled
  dev_age: 0..MAX_LATENCY;
  scoreboard: boolean;
  slot_valid: boolean;              -- head decoded in the cycle before, applied now
  slot: entry_t;

  -- RESTORE
  busy: boolean;
  restore_index: restore_t;
  target_pc: pos_t;

  -- STORE BUFFER
  sb: array [sbidx_t] of store_t;
  sb_count: sbcount_t;

  -- CHECKS
  faults: 0..MAX_FAULTS;
  store_issues: array [inst_t] of issue_t;
  dev_load_issues: issue_t;
  stuck: 0..STUCK_LIMIT;

function kind_of(p: inst_t): kind_t;
begin
  if p = dev_load_pos then return DEV_LOAD; endif;
  if p = dev_store_pos then return DEV_STORE; endif;
  if p % 2 = 0 then return ALU; endif;
  return STORE;
end;

function reg_of(p: inst_t): rsel_t;
begin
  if kind_of(p) = ALU | kind_of(p) = DEV_LOAD then return (p / 2) % NUM_REGS + 1; endif;
  return 0;
end;

function golden(r: reg_t; limit: pos_t): val_t;
var v: val_t;
begin
  v := -1;
  for p: inst_t do
    if p < limit & reg_of(p) = r then v := p; endif;
  endfor;
  return v;
end;

procedure push_entry(r: rsel_t; v: val_t; last: boolean; dev: boolean);
begin
  if journal_count = JOURNAL_SIZE then error "journal overflow"; endif;
  undefine journal[journal_count];
  journal[journal_count].reg := r;
  if r != 0 then journal[journal_count].val := v; endif;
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

function work_left(): boolean;
begin
  return pc < PROG_LEN | journal_count > 0 | slot_valid | sb_count > 0 | closed_pending | open_count > 0
         | busy;
end;

ruleset load_at: inst_t; store_at: inst_t do
  startstate "reset"
    dev_load_pos := load_at;
    dev_store_pos := store_at;
    pc := 0;
    for r: reg_t do
      rf[r] := -1;
      bank[r] := -1;
      shadow[r] := -1;
      pend[r] := false;
    endfor;
    open_seq := 1;
    open_count := 0;
    owed_close := false;
    closed_pending := false;
    undefine closed_seq;
    closed_dev := false;
    capture := false;
    undefine pending_pc;
    committed_pc := 0;
    undefine journal;
    journal_count := 0;
    dev_slot := false;
    dev_wait := false;
    dev_age := 0;
    scoreboard := false;
    slot_valid := false;
    undefine slot;
    busy := false;
    restore_index := 0;
    undefine target_pc;
    undefine sb;
    sb_count := 0;
    faults := 0;
    for p: inst_t do store_issues[p] := 0; endfor;
    dev_load_issues := 0;
    stuck := 0;
  endstartstate;
endruleset;

-- One clock cycle. The parameters are the environment for this cycle: an
-- instruction is ready in W, it carries an uncorrectable error flag, the
-- journal head takes a double-bit error before it is decoded, the device
-- load data returns. A W request may meet any content of the slot.
ruleset w_valid: boolean; rollback_req: boolean; corrupt_head: boolean; ret: boolean do
rule "cycle"
  dev_load_pos != dev_store_pos
  & work_left()
  & (!rollback_req | w_valid)
  & faults + (rollback_req ? 1 : 0) + (corrupt_head ? 1 : 0) <= MAX_FAULTS
  & (!corrupt_head | (journal_count > 0 & journal[0].filled & !journal[0].dev & !journal[0].corrupt))
  & (!ret | (dev_wait & dev_age >= 1))
  & !(dev_wait & dev_age = MAX_LATENCY & !ret)
  & !(w_valid & (pc = PROG_LEN | busy))
==>
var
  kind: kind_t;
  quiesced: boolean;
  journal_full: boolean;
  close_due: boolean;
  close_req: boolean;
  decode_valid: boolean;
  decode_fire: boolean;
  slot_dbe: boolean;
  rollback: boolean;
  keep: boolean;
  drain_end: boolean;
  old_dev_slot: boolean;
  commit: boolean;
  end_at_commit: boolean;
  bare_end: boolean;
  has_write: rsel_t;
  target: pos_t;
  head: entry_t;
  dev_store_waiting: boolean;
  old_pc: pos_t;
  old_capture: boolean;
  released_seq: seq_t;
  kept: sbcount_t;
  kept_entry: boolean;
begin
  if w_valid then kind := kind_of(pc); endif;
  old_pc := pc;
  old_capture := capture;
  old_dev_slot := dev_slot;
  if corrupt_head then
    journal[0].corrupt := true;
    faults := faults + 1;
  endif;

  -- STATUS FROM REGISTERED STATE
  quiesced := open_count = 0 & !closed_pending;
  journal_full := journal_count = JOURNAL_SIZE;
  close_req := (w_valid & kind = DEV_LOAD) | pc = PROG_LEN;
  close_due := owed_close | close_req | sb_count = SB_SIZE | open_count >= CLOSE_AT;
  dev_store_waiting := exists i: sbidx_t do i < sb_count & sb[i].dev endexists;

  -- DRAIN DECISION
  -- The slot decides from registers: a double-bit entry rolls back, a clean
  -- end entry commits its interval even in a rollback cycle. The head is
  -- decoded into the slot unless a rollback drops it, and the device load
  -- entry is never dropped.
  slot_dbe := slot_valid & slot.corrupt;
  rollback := rollback_req | slot_dbe;
  drain_end := slot_valid & slot.last & !slot.corrupt;
  keep := closed_pending & closed_dev;
  if journal_count > 0 then head := journal[0]; endif;
  decode_valid := journal_count > 0 & head.filled;
  decode_fire := decode_valid & (!rollback | head.dev);

  -- COMMIT DECISION
  commit := w_valid & !rollback & !journal_full & !busy;
  if commit & kind = DEV_LOAD then
    commit := quiesced & !dev_store_waiting & !dev_slot;
  endif;
  if commit & (kind = STORE | kind = DEV_STORE) then
    commit := sb_count < SB_SIZE;
  endif;
  if commit & scoreboard & reg_of(pc) = reg_of(dev_load_pos) & reg_of(pc) != 0 then
    commit := false;
  endif;

  end_at_commit := commit & !closed_pending
                   & (close_due | kind = DEV_STORE | kind = DEV_LOAD | open_count + 1 = CLOSE_AT);
  bare_end := !commit & !rollback & close_due & open_count > 0 & !closed_pending & !journal_full;

  if w_valid & !commit & !rollback then
    if stuck = STUCK_LIMIT then error "W waits without bound"; endif;
    stuck := stuck + 1;
  else
    stuck := 0;
  endif;

  -- STORE BUFFER ISSUE OF A RELEASED ENTRY
  if sb_count > 0 & sb[0].released & !(sb[0].dev & dev_wait) then
    if sb[0].pos >= committed_pc then error "store left before its interval committed"; endif;
    if store_issues[sb[0].pos] = 2 then error "store issued three times"; endif;
    store_issues[sb[0].pos] := store_issues[sb[0].pos] + 1;
    for i: sbidx_t do
      if i + 1 < sb_count then sb[i] := sb[i + 1]; endif;
    endfor;
    sb_count := sb_count - 1;
    undefine sb[sb_count];
  endif;

  -- RESTORE COPY, ONE REGISTER PER CYCLE
  -- It reads the bank before this cycle's apply, and skips the device load
  -- register while its entry has not been applied.
  if busy then
    restore_index := restore_index + 1;
    if !(old_dev_slot & restore_index = reg_of(dev_load_pos)) then
      rf[restore_index] := bank[restore_index];
    endif;
    if restore_index = NUM_REGS then
      busy := false;
      for r: reg_t do
        if !(scoreboard & r = reg_of(dev_load_pos)) & rf[r] != golden(r, target_pc) then
          error "restored register differs from the target snapshot";
        endif;
      endfor;
      restore_index := 0;
    endif;
  endif;

  -- ROLLBACK TARGET
  -- The closed interval is the target when it is kept or commits now
  if rollback then
    if keep | drain_end then
      if old_capture then target := old_pc; else target := pending_pc; endif;
    else
      target := committed_pc;
    endif;
  endif;

  -- APPLY AND BANK FLIP
  if slot_valid then
    if !slot.corrupt & slot.reg != 0 then
      shadow[slot.reg] := slot.val;
      pend[slot.reg] := true;
    endif;
    if slot.dev then
      dev_slot := false;
      scoreboard := false;
    endif;
    if drain_end then
      if !closed_pending then error "end flag without a closed interval"; endif;
      for r: reg_t do
        if pend[r] then
          bank[r] := shadow[r];
          pend[r] := false;
        endif;
      endfor;
      if old_capture then committed_pc := old_pc; else committed_pc := pending_pc; endif;
      for r: reg_t do
        if bank[r] != golden(r, committed_pc) then
          error "committed bank differs from its snapshot";
        endif;
      endfor;
      released_seq := closed_seq;
      for i: sbidx_t do
        if i < sb_count & sb[i].seq = released_seq then sb[i].released := true; endif;
      endfor;
      closed_pending := false;
      undefine closed_seq;
      closed_dev := false;
    endif;
  endif;

  -- DECODE AHEAD
  if decode_fire then
    slot := head;
    slot_valid := true;
    pop_entry();
  else
    slot_valid := false;
    undefine slot;
  endif;

  -- SNAPSHOT CAPTURE
  if old_capture then
    pending_pc := old_pc;
    capture := false;
  endif;

  -- DEVICE LOAD RETURN
  if dev_wait then
    if ret then
      journal[0].filled := true;
      rf[journal[0].reg] := journal[0].val;
      dev_wait := false;
      dev_age := 0;
    else
      dev_age := dev_age + 1;
    endif;
  endif;

  -- COMMIT AND JOURNAL APPEND
  if commit then
    has_write := reg_of(pc);
    if kind = DEV_LOAD then
      push_entry(has_write, pc, true, true);
      dev_load_issues := dev_load_issues + 1;
      dev_slot := true;
      dev_wait := true;
      dev_age := 0;
      scoreboard := true;
    elsif has_write != 0 | end_at_commit then
      push_entry(has_write, pc, end_at_commit, false);
    endif;
    if kind = ALU then rf[has_write] := pc; endif;
    if kind = STORE | kind = DEV_STORE then
      sb[sb_count].pos := pc;
      sb[sb_count].seq := open_seq;
      sb[sb_count].dev := kind = DEV_STORE;
      sb[sb_count].released := false;
      sb_count := sb_count + 1;
    endif;
    pc := pc + 1;
  elsif bare_end then
    push_entry(0, -1, true, false);
  endif;

  if end_at_commit | bare_end then
    if closed_pending then error "second closed interval"; endif;
    closed_pending := true;
    closed_seq := open_seq;
    closed_dev := commit & kind = DEV_LOAD;
    open_seq := 1 - open_seq;
    open_count := 0;
    owed_close := false;
    capture := true;
  elsif commit then
    if open_count < CLOSE_AT then open_count := open_count + 1; endif;
    if kind = DEV_STORE then owed_close := true; endif;
  endif;

  -- ROLLBACK
  if rollback then
    if rollback_req then faults := faults + 1; endif;
    kept_entry := journal_count > 0 & journal[0].dev;
    for i: jidx_t do
      if !(kept_entry & i = 0) then undefine journal[i]; endif;
    endfor;
    if kept_entry then journal_count := 1; else journal_count := 0; endif;
    for r: reg_t do pend[r] := false; endfor;
    if !(keep & closed_pending) then
      closed_pending := false;
      undefine closed_seq;
      closed_dev := false;
      capture := false;
    endif;
    open_count := 0;
    owed_close := false;
    kept := 0;
    for i: sbidx_t do
      if i < sb_count & sb[i].released then kept := kept + 1; endif;
    endfor;
    for i: sbidx_t do
      if i >= kept then undefine sb[i]; endif;
    endfor;
    sb_count := kept;
    busy := true;
    restore_index := 0;
    target_pc := target;
    pc := target;
  endif;
endrule;
endruleset;

rule "finished"
  dev_load_pos = dev_store_pos | !work_left()
==>
endrule;

-- CHECKS
invariant "every store and device access issued at most once"
  (forall p: inst_t do store_issues[p] <= 1 endforall) & dev_load_issues <= 1;

invariant "every device access issued exactly once at the end"
  dev_load_pos = dev_store_pos | work_left()
  | (dev_load_issues = 1 & store_issues[dev_store_pos] = 1
     & forall r: reg_t do rf[r] = golden(r, PROG_LEN) endforall);

invariant "released stores are the oldest"
  forall i: sbidx_t do
    i + 1 >= sb_count | sb[i].released | !sb[i + 1].released
  endforall;

invariant "the device load entry is the journal head or the slot"
  !dev_slot | (journal_count > 0 & journal[0].dev) | (slot_valid & slot.dev);
