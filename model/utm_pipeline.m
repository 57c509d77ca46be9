-- ============================================================================
-- utm_pipeline.m
-- Window, leaf cache pipeline and pop loop, cycle by cycle
-- ============================================================================

const
  BLOCKS       : 2;
  SLOTS        : 1;
  WAYS         : 1;
  MSHRS        : 2;
  MSHR_HELD    : 1;
  WB_ENTRIES   : 1;
  COMMANDS     : 2;
  POPS         : 2;
  WINDOW       : 4;
  OPS          : 2;
  GATE         : 1;
  NOW_MAX      : 1;
  PREFETCHES   : 0;
  WAITS        : POPS;
  -- events of the holds in a cycle: the epoch of one MSHR's hold, a
  -- give-up, and none, which is EVENTS
  EVENTS       : PREFETCHES > 0 ? MSHRS + 1 : 0;
  CODES        : BLOCKS * SLOTS * 4;

  -- cycles after a RES_RETRY verdict in which a younger non-replay of the
  -- block is retried too. 0 leaves only the pipeline rule, which looks at
  -- the read and write stages.
  SHADOW       : 3;
  -- start with a timer or a FREE slot in the first slot of each block, the
  -- heap in step with memory and no block resident
  WARM         : true;
  -- cycles by which the root sees the pop gate late
  GATE_LAG     : 0;
  -- a parked EXPIRE invalidates its block's entry at the last level
  HIDE         : true;
  -- an executed EXPIRE sends the block minimum even when it is unchanged
  EXPIRE_SENDS : true;
  -- an install counts the operation in the tag stage as in flight
  INSTALL_INTERLOCK : true;
  -- a filled block with a victim holds issue until the RAM is free
  INSTALL_PRIORITY  : true;
  -- an EXPIRE that finds no MSHR waits in the leaf cache for the next one
  -- that frees, and no other miss or prefetch opens one meanwhile
  EXPIRE_FIRST : true;
  -- a held prefetch fill gives its MSHR up to a waiting EXPIRE, or to a
  -- command that finds no shared MSHR free
  GIVE_UP      : true;
  -- a hold that a join and a give-up or its epoch meet in one cycle ends by
  -- the join only
  JOIN_WINS    : true;
  -- a prefetch chosen to give up while its read is out frees its MSHR when
  -- the read returns, so its read ID is never reused early
  DROP_ON_RETURN : true;
  -- a hold still held one epoch after its listed deadline is dropped
  EPOCH        : true;
  -- a hold is of the decided group only while a group is outstanding and
  -- its listed deadline is not later than the group's. Off, while its
  -- listed deadline is not later than now (case 6.15).
  DECIDED_BY_GROUP : true;
  -- a walk listing whose level entry is written after the read is dropped
  LIST_DROP    : true;

type
  block_t   : 0..BLOCKS-1;
  slot_t    : 0..SLOTS-1;
  way_t     : 0..WAYS-1;
  mshr_t    : 0..MSHRS-1;
  wb_t      : 0..WB_ENTRIES-1;
  win_t     : 0..WINDOW-1;
  count_t   : 0..WINDOW;
  tally_t   : 0..OPS+BLOCKS;
  time_t    : 0..NOW_MAX;
  gate_t    : 0..GATE-1;
  gate_ref_t: 0..GATE;
  pops_t    : 0..POPS;

  state_e   : enum { FREE, ARMED };
  kind_e    : enum { START, STOP, RESTART, EXPIRE };
  slot_e    : enum { WAITING, ISSUED, PARKED, RETRIED, REPLAY };
  verdict_e : enum { HIT, PARK, RETRY };
  mshr_e    : enum { M_IDLE, M_WAIT_WB, M_READ, M_FILLED, M_HELD };
  wait_t    : 0..WAITS-1;
  -- what a cycle did to a hold, for the cover statements only
  seen_e    : enum { SEEN_NONE, SEEN_GIVE_UP_MET, SEEN_EPOCH_MET, SEEN_MARK_JOINED,
                     SEEN_COMMAND_GIVE_UP };

  entry_t : record
    state    : state_e;
    deadline : time_t;
  end;

  block_data_t : array [slot_t] of entry_t;

  -- deadline is 0 while not valid
  minimum_t : record
    valid    : boolean;
    deadline : time_t;
  end;

  -- block is 0 while not valid
  root_t : record
    valid    : boolean;
    deadline : time_t;
    block    : block_t;
  end;

  -- kept in window order, oldest first; an EXPIRE names its deadline
  window_entry_t : record
    kind     : kind_e;
    block    : block_t;
    slot     : slot_t;
    deadline : time_t;
    gate     : gate_ref_t;
    state    : slot_e;
    executed : boolean;
  end;

  stage_t : record
    valid   : boolean;
    win     : win_t;
    replay  : boolean;
    block   : block_t;
    verdict : verdict_e;
    way     : way_t;
    data    : block_data_t;
  end;

  line_t : record
    valid    : boolean;
    block    : block_t;
    data     : block_data_t;
    stored   : minimum_t;
    dirty    : boolean;
    pin      : count_t;
    inflight : 0..3;
  end;

  -- A prefetch is a hold until an operation joins it. listed is the
  -- deadline it was listed for, and drop marks a hold given up while its
  -- read is out.
  mshr_entry_t : record
    state    : mshr_e;
    block    : block_t;
    held     : boolean;
    prefetch : boolean;
    parked   : count_t;
    data     : block_data_t;
    listed   : time_t;
    drop     : boolean;
  end;

  -- EXPIRE waiting for an MSHR, oldest first
  wait_entry_t : record
    valid  : boolean;
    block  : block_t;
    parked : count_t;
  end;

  wb_entry_t : record
    valid : boolean;
    block : block_t;
    data  : block_data_t;
  end;

  notice_t : record
    valid  : boolean;
    block  : block_t;
    parked : count_t;
  end;

  result_t : record
    valid   : boolean;
    win     : win_t;
    verdict : verdict_e;
  end;

  -- leaf cache to level, and level to root
  update_t : record
    valid   : boolean;
    upd     : boolean;
    block   : block_t;
    minimum : minimum_t;
    pop     : boolean;
    gate    : gate_ref_t;
  end;

  root_update_t : record
    valid : boolean;
    upd   : boolean;
    root  : root_t;
    pop   : boolean;
    gate  : gate_ref_t;
  end;

  gate_entry_t : record
    valid    : boolean;
    deadline : time_t;
  end;

  gate_array_t : array [gate_t] of gate_entry_t;

var
  -- window
  window       : array [win_t] of window_entry_t;
  window_count : count_t;
  entered      : 0..OPS;
  reference    : array [block_t] of block_data_t;
  issued_last  : boolean;

  -- leaf cache
  tag_stage    : stage_t;
  read_stage   : stage_t;
  write_stage  : stage_t;
  result       : result_t;
  notice       : notice_t;
  line         : array [way_t] of line_t;
  mshr         : array [mshr_t] of mshr_entry_t;
  wb           : array [wb_t] of wb_entry_t;
  shadow       : array [block_t] of 0..SHADOW;
  expire_wait  : array [wait_t] of wait_entry_t;
  prefetches   : 0..PREFETCHES;
  give_request : boolean;
  reads        : array [mshr_t] of 0..2;

  -- heap and root
  to_level     : update_t;
  level        : array [block_t] of minimum_t;
  to_root      : root_update_t;
  root         : root_t;
  pops_out     : pops_t;
  group        : time_t;
  popped       : array [block_t] of boolean;
  listed       : array [block_t] of boolean;
  gate         : gate_array_t;
  gate_late    : gate_array_t;
  now          : time_t;

  -- memory and checks
  memory       : array [block_t] of block_data_t;
  truth        : array [block_t] of block_data_t;
  starts       : tally_t;
  stops        : tally_t;
  expired      : tally_t;
  last_event   : time_t;
  hold_ends    : 0..PREFETCHES;
  seen         : seen_e;

-- ============================================================================
-- Helpers
-- ============================================================================

function same_data(a: block_data_t; b: block_data_t): boolean;
begin
  for slot: slot_t do
    if a[slot].state != b[slot].state | a[slot].deadline != b[slot].deadline then
      return false;
    end;
  end;
  return true;
end;

function same_minimum(a: minimum_t; b: minimum_t): boolean;
begin
  return a.valid = b.valid & a.deadline = b.deadline;
end;

function same_root(a: root_t; b: root_t): boolean;
begin
  return a.valid = b.valid & a.deadline = b.deadline & a.block = b.block;
end;

function minimum(data: block_data_t): minimum_t;
var result: minimum_t;
begin
  result.valid := false;
  result.deadline := 0;
  for slot: slot_t do
    if data[slot].state = ARMED
       & (!result.valid | data[slot].deadline < result.deadline) then
      result.valid := true;
      result.deadline := data[slot].deadline;
    end;
  end;
  return result;
end;

-- ties go to the lower block
function row_minimum(): root_t;
var result: root_t;
begin
  result.valid := false;
  result.deadline := 0;
  result.block := 0;
  for block: block_t do
    if level[block].valid
       & (!result.valid | level[block].deadline < result.deadline) then
      result.valid := true;
      result.deadline := level[block].deadline;
      result.block := block;
    end;
  end;
  return result;
end;

-- sequential effect of one operation on its block
function execute(kind: kind_e; slot: slot_t; deadline: time_t;
                 data: block_data_t): block_data_t;
var result: block_data_t;
begin
  result := data;
  switch kind
  case START:
    if data[slot].state = FREE then
      result[slot].state := ARMED;
      result[slot].deadline := deadline;
    end;
  case STOP:
    if data[slot].state = ARMED then
      result[slot].state := FREE;
      result[slot].deadline := 0;
    end;
  case RESTART:
    if data[slot].state = ARMED then result[slot].deadline := deadline; end;
  case EXPIRE:
    for index: slot_t do
      if data[index].state = ARMED & data[index].deadline = deadline then
        result[index].state := FREE;
        result[index].deadline := 0;
      end;
    end;
  end;
  return result;
end;

function line_of(block: block_t): 0..WAYS;
begin
  for way: way_t do
    if line[way].valid & line[way].block = block then return way; end;
  end;
  return WAYS;
end;

function mshr_of(block: block_t): 0..MSHRS;
begin
  for index: mshr_t do
    if mshr[index].state != M_IDLE & mshr[index].block = block then return index; end;
  end;
  return MSHRS;
end;

function wait_of(block: block_t): 0..WAITS;
begin
  for index: wait_t do
    if expire_wait[index].valid & expire_wait[index].block = block then return index; end;
  end;
  return WAITS;
end;

function wait_free(): 0..WAITS;
begin
  for index: wait_t do
    if !expire_wait[index].valid then return index; end;
  end;
  return WAITS;
end;

function expire_waiting(): boolean;
begin
  return expire_wait[0].valid;
end;

function held_count(): 0..MSHRS;
var count: 0..MSHRS;
begin
  count := 0;
  for index: mshr_t do
    if mshr[index].state = M_HELD then count := count + 1; end;
  end;
  return count;
end;

function is_hold(index: mshr_t): boolean;
begin
  return mshr[index].state != M_IDLE & mshr[index].prefetch & mshr[index].parked = 0;
end;

function open_holds(): 0..MSHRS;
var count: 0..MSHRS;
begin
  count := 0;
  for index: mshr_t do
    if is_hold(index) then count := count + 1; end;
  end;
  return count;
end;

-- holds given up whose reads are still out
function drops_pending(): 0..MSHRS;
var count: 0..MSHRS;
begin
  count := 0;
  for index: mshr_t do
    if is_hold(index) then
      if mshr[index].drop then count := count + 1; end;
    end;
  end;
  return count;
end;

function idle_count(): 0..MSHRS;
var count: 0..MSHRS;
begin
  count := 0;
  for index: mshr_t do
    if mshr[index].state = M_IDLE then count := count + 1; end;
  end;
  return count;
end;

function waiting_count(): 0..WAITS;
var count: 0..WAITS;
begin
  count := 0;
  for index: wait_t do
    if expire_wait[index].valid then count := count + 1; end;
  end;
  return count;
end;

-- a hold of the group already decided is never given up
function decided_hold(index: mshr_t): boolean;
begin
  if DECIDED_BY_GROUP then
    return pops_out > 0 & mshr[index].listed <= group;
  end;
  return mshr[index].listed <= now;
end;

-- the hold that gives up next: not of the decided group, not yet given up,
-- latest listed deadline first and ties to the lower MSHR
function give_candidate(): 0..MSHRS;
var best: 0..MSHRS;
begin
  best := MSHRS;
  for index: mshr_t do
    if is_hold(index) then
      if !mshr[index].drop & !decided_hold(index) then
        if best = MSHRS then
          best := index;
        elsif mshr[index].listed > mshr[best].listed then
          best := index;
        end;
      end;
    end;
  end;
  return best;
end;

-- waiting EXPIREs that neither a free MSHR nor a drop still to come will
-- serve
function expire_short(): boolean;
begin
  return expire_waiting() & waiting_count() > drops_pending() + idle_count();
end;

function wb_of(block: block_t): 0..WB_ENTRIES;
begin
  for index: wb_t do
    if wb[index].valid & wb[index].block = block then return index; end;
  end;
  return WB_ENTRIES;
end;

function owner_holds_truth(block: block_t): boolean;
var way: 0..WAYS; index: 0..WB_ENTRIES;
begin
  way := line_of(block);
  index := wb_of(block);
  if way != WAYS then return same_data(line[way].data, truth[block]); end;
  if index != WB_ENTRIES then return same_data(wb[index].data, truth[block]); end;
  return same_data(memory[block], truth[block]);
end;

function armed_count(): tally_t;
var count: tally_t;
begin
  count := 0;
  for block: block_t do
    for slot: slot_t do
      if truth[block][slot].state = ARMED then count := count + 1; end;
    end;
  end;
  return count;
end;

-- commands have fewer than their share of MSHRS - MSHR_HELD open
function below_share(): boolean;
var shared: 0..MSHRS;
begin
  shared := 0;
  for index: mshr_t do
    if mshr[index].state != M_IDLE & !mshr[index].held then shared := shared + 1; end;
  end;
  return shared < MSHRS - MSHR_HELD;
end;

function free_mshr_for(reserved_class: boolean): 0..MSHRS;
var shared: 0..MSHRS;
begin
  shared := 0;
  for index: mshr_t do
    if mshr[index].state != M_IDLE & !mshr[index].held then shared := shared + 1; end;
  end;
  if !reserved_class & shared >= MSHRS - MSHR_HELD then return MSHRS; end;
  for index: mshr_t do
    if mshr[index].state = M_IDLE then return index; end;
  end;
  return MSHRS;
end;

function expire_entries(): pops_t;
var count: pops_t;
begin
  count := 0;
  for win: win_t do
    if win < window_count & window[win].kind = EXPIRE then count := count + 1; end;
  end;
  return count;
end;

function gate_open(deadline: time_t): boolean;
begin
  for index: gate_t do
    if GATE_LAG = 0 then
      if gate[index].valid & gate[index].deadline < deadline then return false; end;
    else
      if gate_late[index].valid & gate_late[index].deadline < deadline then return false; end;
    end;
  end;
  return true;
end;

function command_kind(code: 0..CODES): kind_e;
begin
  switch code % 4
  case 0, 1: return START;
  case 2:    return STOP;
  else       return RESTART;
  end;
end;

function command_duration(code: 0..CODES): 0..1;
begin
  if code % 4 = 0 then return 0; end;
  if code % 4 = 2 then return 0; end;
  return 1;
end;

function command_room(): boolean;
begin
  return window_count - expire_entries() < COMMANDS;
end;

function free_gate(): gate_ref_t;
begin
  for index: gate_t do
    if !gate[index].valid then return index; end;
  end;
  return GATE;
end;

function quiescent(): boolean;
begin
  return window_count = 0 & !tag_stage.valid & !read_stage.valid
         & !write_stage.valid & !result.valid & !notice.valid
         & !to_level.valid & !to_root.valid & pops_out = 0;
end;

function live(block: block_t): boolean;
begin
  for slot: slot_t do
    if truth[block][slot].state = ARMED then return true; end;
  end;
  return false;
end;

function pinned(block: block_t): boolean;
var way: 0..WAYS;
begin
  way := line_of(block);
  if way = WAYS then return false; end;
  return line[way].pin > 0;
end;

function heap_matches(): boolean;
var block_minimum: minimum_t; row: root_t;
begin
  for block: block_t do
    block_minimum := minimum(truth[block]);
    if !same_minimum(level[block], block_minimum) then return false; end;
  end;
  row := row_minimum();
  return same_root(root, row);
end;

procedure clear_stage(var stage: stage_t);
begin
  stage.valid := false;
  undefine stage.win;
  undefine stage.replay;
  undefine stage.block;
  undefine stage.verdict;
  undefine stage.way;
  undefine stage.data;
end;

procedure clear_update(var message: update_t);
begin
  message.valid := false;
  undefine message.upd;
  undefine message.block;
  undefine message.minimum;
  undefine message.pop;
  undefine message.gate;
end;

procedure clear_root_update(var message: root_update_t);
begin
  message.valid := false;
  undefine message.upd;
  undefine message.root;
  undefine message.pop;
  undefine message.gate;
end;

procedure remove_entry(win: win_t);
begin
  for index: win_t do
    if index >= win & index + 1 < window_count then window[index] := window[index + 1]; end;
  end;
  window_count := window_count - 1;
  undefine window[window_count];
  if tag_stage.valid & tag_stage.win > win then tag_stage.win := tag_stage.win - 1; end;
  if read_stage.valid & read_stage.win > win then read_stage.win := read_stage.win - 1; end;
  if write_stage.valid & write_stage.win > win then write_stage.win := write_stage.win - 1; end;
end;

procedure add_entry(kind: kind_e; block: block_t; slot: slot_t;
                    deadline: time_t; gate_ref: gate_ref_t);
begin
  window[window_count].kind     := kind;
  window[window_count].block    := block;
  window[window_count].slot     := slot;
  window[window_count].deadline := deadline;
  window[window_count].gate     := gate_ref;
  window[window_count].state    := WAITING;
  window[window_count].executed := false;
  window_count := window_count + 1;
  reference[block] := execute(kind, slot, deadline, reference[block]);
end;

-- the read ID is the MSHR number
procedure open_mshr(index: mshr_t; block: block_t; held: boolean; prefetch: boolean;
                    parked: count_t);
begin
  mshr[index].block    := block;
  mshr[index].held     := held;
  mshr[index].prefetch := prefetch;
  mshr[index].parked   := parked;
  undefine mshr[index].listed;
  mshr[index].drop     := false;
  if wb_of(block) != WB_ENTRIES then
    mshr[index].state := M_WAIT_WB;
  else
    mshr[index].state := M_READ;
    reads[index] := reads[index] + 1;
  end;
end;

procedure free_mshr(index: mshr_t);
begin
  mshr[index].state := M_IDLE;
  undefine mshr[index].block;
  undefine mshr[index].held;
  undefine mshr[index].prefetch;
  undefine mshr[index].parked;
  undefine mshr[index].data;
  undefine mshr[index].listed;
  undefine mshr[index].drop;
end;

-- a hold ends by a join, a give-up or its epoch, once
procedure end_hold(index: mshr_t);
begin
  assert is_hold(index) "hold ended twice";
  hold_ends := hold_ends + 1;
end;

-- a fill is dropped without an install
procedure drop_mshr(index: mshr_t);
begin
  assert mshr[index].parked = 0 "join met a freed MSHR";
  free_mshr(index);
end;

procedure clear_wait(index: wait_t);
begin
  expire_wait[index].valid := false;
  undefine expire_wait[index].block;
  undefine expire_wait[index].parked;
end;

-- an EXPIRE waits at the tail of the queue
procedure push_wait(block: block_t);
var index: 0..WAITS;
begin
  index := wait_free();
  expire_wait[index].valid  := true;
  expire_wait[index].block  := block;
  expire_wait[index].parked := 1;
end;

-- the oldest waiting EXPIRE takes an MSHR
procedure move_wait(index: mshr_t);
begin
  open_mshr(index, expire_wait[0].block, true, false, expire_wait[0].parked);
  for w: wait_t do
    if w + 1 < WAITS & expire_wait[w + 1].valid then
      expire_wait[w] := expire_wait[w + 1];
    else
      clear_wait(w);
    end;
  end;
end;

-- W1 to W3: the oldest operation that may be issued
function issue_candidate(): 0..WINDOW;
var eligible: boolean;
begin
  for win: win_t do
    if win < window_count then
      alias entry: window[win] do
        if entry.state = WAITING | entry.state = RETRIED | entry.state = REPLAY then
          eligible := true;
          for other: win_t do
            if other < window_count & other != win & window[other].block = entry.block then
              -- W3: replays before any other operation of the block
              if entry.state != REPLAY & window[other].state = REPLAY then eligible := false; end;
              -- W1: nothing behind a parked, retried or replaying operation
              if other < win
                 & (window[other].state = PARKED | window[other].state = RETRIED
                    | window[other].state = REPLAY) then
                eligible := false;
              end;
              -- W2: a retried operation waits for the results of younger issues
              if entry.state = RETRIED & other > win & window[other].state = ISSUED then
                eligible := false;
              end;
            end;
          end;
          if eligible then return win; end;
        end;
      end;
    end;
  end;
  return WINDOW;
end;

-- ============================================================================
-- Pipeline steps, each reading the registers as they were at the clock edge
-- ============================================================================

procedure window_receive();
var parked: count_t;
begin
  if result.valid then
    assert window[result.win].state = ISSUED "result for an operation not issued";
    switch result.verdict
    case HIT:   remove_entry(result.win);
    case PARK:  window[result.win].state := PARKED;
    case RETRY: window[result.win].state := RETRIED;
    end;
  end;
  if notice.valid then
    parked := 0;
    for win: win_t do
      if win < window_count & window[win].block = notice.block & window[win].state = PARKED then
        window[win].state := REPLAY;
        parked := parked + 1;
      end;
    end;
    assert parked = notice.parked "fill notice does not match the parked operations";
    notice.valid := false;
    undefine notice.block;
    undefine notice.parked;
  end;
end;

-- root applies the level's message
procedure root_step();
begin
  if to_root.valid then
    if to_root.upd then root := to_root.root; end;
    if to_root.pop then
      assert pops_out > 0 "pop marker with no pop outstanding";
      pops_out := pops_out - 1;
    end;
    if to_root.gate != GATE then
      assert gate[to_root.gate].valid "gate marker for a free gate entry";
      gate[to_root.gate].valid := false;
      gate[to_root.gate].deadline := 0;
    end;
  end;
  clear_root_update(to_root);
end;

-- level applies the leaf cache's message and forwards a changed row minimum
-- or a marker
procedure level_step();
var before: root_t; after: root_t;
begin
  if to_level.valid then
    before := row_minimum();
    if to_level.upd then
      level[to_level.block] := to_level.minimum;
      if LIST_DROP then listed[to_level.block] := false; end;
    end;
    after := row_minimum();
    if !same_root(before, after) | to_level.pop | to_level.gate != GATE then
      to_root.valid := true;
      to_root.upd   := !same_root(before, after);
      to_root.root  := after;
      to_root.pop   := to_level.pop;
      to_root.gate  := to_level.gate;
    end;
  end;
  clear_update(to_level);
end;

-- write stage: checks, RAM write, update message and result
procedure write_step(var next_result: result_t);
var before: block_data_t; after: block_data_t; new_minimum: minimum_t;
    changed: boolean;
begin
  next_result.valid := write_stage.valid;
  if write_stage.valid then
    next_result.win     := write_stage.win;
    next_result.verdict := write_stage.verdict;
    alias entry: window[write_stage.win] do
      if write_stage.verdict = HIT then
        for other: win_t do
          if other < write_stage.win & window[other].block = entry.block then
            assert window[other].executed "O1: operation executed ahead of an older one";
          end;
        end;
        assert line[write_stage.way].valid & line[write_stage.way].block = entry.block
          "ownership: way changed block under an operation";
        before := write_stage.data;
        assert same_data(before, truth[entry.block])
          "data: operation saw a value other than in window order";
        after := execute(entry.kind, entry.slot, entry.deadline, before);

        switch entry.kind
        case START:
          assert before[entry.slot].state = FREE "START found its slot taken";
          starts := starts + 1;
        case STOP:
          if before[entry.slot].state = ARMED then stops := stops + 1; end;
        case EXPIRE:
          for slot: slot_t do
            if before[slot].state = ARMED & before[slot].deadline = entry.deadline then
              assert entry.deadline <= now "O7: event before its deadline";
              assert entry.deadline >= last_event "O7: event after one of a later deadline";
              last_event := entry.deadline;
              expired := expired + 1;
            end;
          end;
        else
        end;

        if !same_data(before, after) then
          line[write_stage.way].data  := after;
          line[write_stage.way].dirty := true;
        end;
        line[write_stage.way].inflight := line[write_stage.way].inflight - 1;

        -- an EXPIRE always sends the block minimum, an insert its gate marker
        new_minimum := minimum(after);
        changed := !same_minimum(new_minimum, line[write_stage.way].stored);
        line[write_stage.way].stored := new_minimum;
        if changed | entry.kind = EXPIRE | entry.gate != GATE then
          to_level.valid   := true;
          to_level.upd     := changed | (entry.kind = EXPIRE & EXPIRE_SENDS);
          to_level.block   := entry.block;
          to_level.minimum := new_minimum;
          to_level.pop     := entry.kind = EXPIRE;
          to_level.gate    := entry.gate;
        end;
        truth[entry.block] := after;
        entry.executed := true;
      elsif write_stage.verdict = PARK & entry.kind = EXPIRE & HIDE then
        to_level.valid            := true;
        to_level.upd              := true;
        to_level.block            := entry.block;
        to_level.minimum.valid    := false;
        to_level.minimum.deadline := 0;
        to_level.pop              := false;
        to_level.gate             := GATE;
      end;
    end;
  else
    undefine next_result.win;
    undefine next_result.verdict;
  end;
end;

-- tag stage verdict from the tables at the clock edge
procedure tag_step(var next_read: stage_t; var joined: 0..MSHRS; pipeline_retry: boolean;
                   wait_edge: boolean);
var way: 0..WAYS; index: 0..MSHRS; kind: kind_e; waiter: 0..WAITS;
begin
  next_read := tag_stage;
  joined := MSHRS;
  if tag_stage.valid then
    kind := window[tag_stage.win].kind;
    way := line_of(tag_stage.block);
    if !tag_stage.replay & (pipeline_retry | shadow[tag_stage.block] > 0) then
      next_read.verdict := RETRY;
    elsif way != WAYS then
      if line[way].pin > 0 & !tag_stage.replay then
        next_read.verdict := RETRY;
      else
        assert !tag_stage.replay | line[way].pin > 0 "replay reached a line without pins";
        next_read.verdict := HIT;
        next_read.way     := way;
        line[way].inflight := line[way].inflight + 1;
        if tag_stage.replay then line[way].pin := line[way].pin - 1; end;
      end;
    else
      assert !tag_stage.replay "replay missed";
      index := mshr_of(tag_stage.block);
      waiter := wait_of(tag_stage.block);
      if index != MSHRS then
        -- an operation that joins a hold releases it to install, and keeps
        -- the read of a hold given up while its read is out
        if is_hold(index) then
          end_hold(index);
          joined := index;
          if mshr[index].drop then seen := SEEN_MARK_JOINED; end;
          mshr[index].drop := false;
        end;
        mshr[index].parked := mshr[index].parked + 1;
        if mshr[index].state = M_HELD then mshr[index].state := M_FILLED; end;
        next_read.verdict := PARK;
      elsif waiter != WAITS then
        expire_wait[waiter].parked := expire_wait[waiter].parked + 1;
        next_read.verdict := PARK;
      else
        if EXPIRE_FIRST & wait_edge then
          index := MSHRS;
        else
          index := free_mshr_for(kind = EXPIRE);
        end;
        if index != MSHRS then
          open_mshr(index, tag_stage.block, kind = EXPIRE, false, 1);
          next_read.verdict := PARK;
        elsif EXPIRE_FIRST & kind = EXPIRE & wait_free() != WAITS then
          push_wait(tag_stage.block);
          next_read.verdict := PARK;
        else
          -- a command below its share that finds every MSHR taken asks for
          -- a give-up, served in a later cycle
          if GIVE_UP & kind != EXPIRE & !wait_edge & idle_count() = 0
             & below_share() & drops_pending() = 0
             & give_candidate() != MSHRS then
            give_request := true;
          end;
          next_read.verdict := RETRY;
        end;
      end;
    end;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

-- first and second give the first slot of blocks 0 and 1: a deadline, or
-- NOW_MAX + 1 for FREE
ruleset first: 0..NOW_MAX+1; second: 0..NOW_MAX+1 do
startstate "reset"
var initial: array [block_t] of 0..NOW_MAX+1;
begin
  undefine window;
  window_count := 0;
  entered := 0;
  issued_last := false;
  for block: block_t do initial[block] := NOW_MAX + 1; end;
  if WARM then
    initial[0] := first;
    if BLOCKS > 1 then initial[1] := second; end;
  end;
  starts := 0;
  for block: block_t do
    for slot: slot_t do
      memory[block][slot].state    := FREE;  memory[block][slot].deadline    := 0;
      if slot = 0 & initial[block] <= NOW_MAX then
        memory[block][slot].state    := ARMED;
        memory[block][slot].deadline := initial[block];
        starts := starts + 1;
      end;
      reference[block][slot] := memory[block][slot];
      truth[block][slot]     := memory[block][slot];
    end;
    shadow[block] := 0;
    if initial[block] <= NOW_MAX then
      level[block].valid := true;
      level[block].deadline := initial[block];
    else
      level[block].valid := false;
      level[block].deadline := 0;
    end;
    popped[block] := false;
    listed[block] := false;
  end;
  for index: wait_t do clear_wait(index); end;
  prefetches := PREFETCHES;
  clear_stage(tag_stage);
  clear_stage(read_stage);
  clear_stage(write_stage);
  result.valid := false;
  undefine result.win;
  undefine result.verdict;
  notice.valid := false;
  undefine notice.block;
  undefine notice.parked;
  for way: way_t do
    line[way].valid := false;
    undefine line[way].block;
    undefine line[way].data;
    undefine line[way].stored;
    undefine line[way].dirty;
    undefine line[way].pin;
    line[way].inflight := 0;
  end;
  for index: mshr_t do
    free_mshr(index);
    reads[index] := 0;
  end;
  give_request := false;
  hold_ends := 0;
  seen := SEEN_NONE;
  for index: wb_t do
    wb[index].valid := false;
    undefine wb[index].block;
    undefine wb[index].data;
  end;
  clear_update(to_level);
  clear_root_update(to_root);
  root := row_minimum();
  pops_out := 0;
  undefine group;
  for index: gate_t do
    gate[index].valid := false;
    gate[index].deadline := 0;
  end;
  if GATE_LAG = 0 then
    undefine gate_late;
  else
    gate_late := gate;
  end;
  now := 0;
  stops := 0; expired := 0;
  last_event := 0;
end;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- Inputs of the cycle: a command code or none, a pop of a block or none, a
-- memory answer (a read for one read ID, the write response, or none), a
-- tick or none, and an event of the holds: the epoch of one hold, a
-- give-up, or none. A give-up may come any number of cycles after a
-- waiting EXPIRE or a command's request needs it, which covers every
-- latency of the design's give-up logic. Command codes run per slot of a
-- block: START of duration 0, START of duration 1, STOP, RESTART of
-- duration 1.
ruleset code: 0..CODES; pop: 0..BLOCKS; answer: 0..MSHRS+1; tick: boolean;
        event: 0..EVENTS do
  rule "cycle"
    (!tick | now < NOW_MAX)
    & (answer > MSHRS | (answer = MSHRS & wb[0].valid)
       | (answer < MSHRS & reads[answer] > 0))
    & (event = EVENTS
       | (event = MSHRS & GIVE_UP & (give_request | (expire_short() & give_candidate() != MSHRS)))
       | (event < MSHRS & event < EVENTS & EPOCH & mshr[event].state = M_HELD
          & is_hold(event) & mshr[event].listed <= now))
    & (code = CODES
       | (entered < OPS & command_room()
          & (code % 4 = 2
             | (now + command_duration(code) <= NOW_MAX & free_gate() != GATE))
          & (code % 4 > 1
             | reference[code / (4 * SLOTS)][(code / 4) % SLOTS].state = FREE)))
    & (pop = BLOCKS
       | (pops_out = 0 & root.valid & root.block = pop & root.deadline <= now
          & expire_entries() < POPS & gate_open(root.deadline))
       | (pops_out > 0 & pops_out < POPS & !popped[pop] & expire_entries() < POPS
          & ((root.valid & root.block = pop & root.deadline = group) | listed[pop])))
  ==>
  var next_read: stage_t; next_result: result_t; candidate: 0..WINDOW;
      install: 0..MSHRS; victim: 0..WAYS; tag_block: block_t; freed: block_t;
      waiting: boolean; pipeline_retry: boolean; gate_ref: gate_ref_t;
      gate_edge: gate_array_t; new_group: boolean; edge_root: root_t;
      kind: kind_e; block: block_t; slot: slot_t;
      start_inflight: array [way_t] of 0..3; start_pin: array [way_t] of count_t;
      wait_edge: boolean; free_index: 0..MSHRS; expire_need: boolean;
      candidate_hold: 0..MSHRS; candidate_held: boolean; joined: 0..MSHRS;
  begin
    gate_edge := gate;
    new_group := pops_out = 0;
    edge_root := root;
    wait_edge := expire_waiting();
    seen := SEEN_NONE;

    -- one give-up a cycle, for waiting EXPIREs that no free MSHR or drop
    -- still to come will serve, or for a command's request
    expire_need := expire_short();
    candidate_hold := MSHRS;
    candidate_held := false;
    if event = MSHRS & event < EVENTS then candidate_hold := give_candidate(); end;
    if candidate_hold != MSHRS then
      candidate_held := mshr[candidate_hold].state = M_HELD;
    end;

    -- registers at the clock edge, for the install decision
    for way: way_t do
      start_inflight[way] := line[way].inflight;
      if line[way].valid then start_pin[way] := line[way].pin; else start_pin[way] := 0; end;
    end;
    install := MSHRS;
    for index: mshr_t do
      if install = MSHRS & mshr[index].state = M_FILLED then install := index; end;
    end;
    victim := WAYS;
    if install != MSHRS & !notice.valid then
      for way: way_t do
        if victim = WAYS & start_inflight[way] = 0 & start_pin[way] = 0
           & (!line[way].valid | !line[way].dirty | !wb[0].valid) then
          victim := way;
        end;
      end;
    end;
    waiting := victim != WAYS;
    if read_stage.valid | write_stage.valid then victim := WAYS; end;
    if victim != WAYS & INSTALL_INTERLOCK & tag_stage.valid then
      tag_block := tag_stage.block;
      if tag_block = mshr[install].block
         | (line[victim].valid & line[victim].block = tag_block) then
        victim := WAYS;
      end;
    end;

    -- L2: an older operation of the block in the read or write stage was
    -- answered RES_RETRY
    pipeline_retry := false;
    if tag_stage.valid then
      if read_stage.valid & read_stage.block = tag_stage.block
         & read_stage.verdict = RETRY then
        pipeline_retry := true;
      end;
      if write_stage.valid & write_stage.block = tag_stage.block
         & write_stage.verdict = RETRY then
        pipeline_retry := true;
      end;
    end;

    -- the oldest waiting EXPIRE takes an MSHR that was free at the edge
    if wait_edge then
      free_index := free_mshr_for(true);
      if free_index != MSHRS then move_wait(free_index); end;
    end;

    -- window takes last cycle's result and notice
    window_receive();

    -- root, level and leaf cache stages, downstream first
    root_step();
    level_step();
    write_step(next_result);
    write_stage := read_stage;
    if read_stage.valid & read_stage.verdict = HIT then
      write_stage.data := line[read_stage.way].data;
    end;
    tag_step(next_read, joined, pipeline_retry, wait_edge);

    -- A hold that a join meets in this cycle is not dropped, and a give-up
    -- passed over for it stays asked for.
    if event < MSHRS & event < EVENTS then
      if JOIN_WINS & joined = event then
        seen := SEEN_EPOCH_MET;
      else
        end_hold(event);
        drop_mshr(event);
      end;
    end;
    if candidate_hold != MSHRS then
      if JOIN_WINS & joined = candidate_hold then
        seen := SEEN_GIVE_UP_MET;
      else
        if candidate_held | !DROP_ON_RETURN then
          end_hold(candidate_hold);
          drop_mshr(candidate_hold);
        else
          mshr[candidate_hold].drop := true;
        end;
        if event = MSHRS then
          give_request := false;
          if !expire_need then seen := SEEN_COMMAND_GIVE_UP; end;
        end;
      end;
    elsif event = MSHRS & event < EVENTS then
      give_request := false;
    end;
    for b: block_t do
      if shadow[b] > 0 then shadow[b] := shadow[b] - 1; end;
    end;
    if next_read.valid & next_read.verdict = RETRY & SHADOW > 0 then
      shadow[next_read.block] := SHADOW;
    end;
    read_stage := next_read;
    result := next_result;
    if !result.valid then undefine result.win; undefine result.verdict; end;

    -- install with the RAM idle
    if victim != WAYS then
      if line[victim].valid & line[victim].dirty then
        wb[0].valid := true;
        wb[0].block := line[victim].block;
        wb[0].data  := line[victim].data;
      end;
      line[victim].valid  := true;
      line[victim].block  := mshr[install].block;
      line[victim].data   := mshr[install].data;
      line[victim].stored := minimum(mshr[install].data);
      line[victim].dirty  := false;
      line[victim].pin    := mshr[install].parked;
      notice.valid  := true;
      notice.block  := mshr[install].block;
      notice.parked := mshr[install].parked;
      free_mshr(install);
    end;

    -- memory; a read answers its ID, and a hold's data is held in its MSHR
    -- unless the hold was given up while reading
    if answer < MSHRS then
      reads[answer] := reads[answer] - 1;
      if mshr[answer].state = M_READ then
        mshr[answer].data := memory[mshr[answer].block];
        if mshr[answer].drop then
          end_hold(answer);
          drop_mshr(answer);
        elsif !is_hold(answer) then
          mshr[answer].state := M_FILLED;
        else
          mshr[answer].state := M_HELD;
        end;
      end;
    end;
    if answer = MSHRS then
      freed := wb[0].block;
      memory[freed] := wb[0].data;
      wb[0].valid := false;
      undefine wb[0].block;
      undefine wb[0].data;
      for index: mshr_t do
        if mshr[index].state = M_WAIT_WB & mshr[index].block = freed then
          mshr[index].state := M_READ;
          reads[index] := reads[index] + 1;
        end;
      end;
    end;

    -- window issues at most one operation every other cycle
    candidate := WINDOW;
    if !issued_last & !(INSTALL_PRIORITY & waiting & victim = WAYS) then
      candidate := issue_candidate();
    end;
    if candidate != WINDOW then
      tag_stage.valid  := true;
      tag_stage.win    := candidate;
      tag_stage.replay := window[candidate].state = REPLAY;
      tag_stage.block  := window[candidate].block;
      undefine tag_stage.verdict;
      undefine tag_stage.way;
      undefine tag_stage.data;
      window[candidate].state := ISSUED;
      issued_last := true;
    else
      clear_stage(tag_stage);
      issued_last := false;
    end;

    -- pop decision from the registers at the clock edge; a pop with none
    -- outstanding starts a group with an empty record
    if pop != BLOCKS then
      if new_group then
        group := edge_root.deadline;
        for b: block_t do popped[b] := false; end;
      end;
      popped[pop] := true;
      listed[pop] := false;
      pops_out := pops_out + 1;
      add_entry(EXPIRE, pop, 0, group, GATE);
    end;

    -- a command enters behind the EXPIRE of the same cycle, and an insert
    -- fixes its deadline and takes its gate entry together
    if code != CODES then
      kind  := command_kind(code);
      block := code / (4 * SLOTS);
      slot  := (code / 4) % SLOTS;
      if kind = STOP then
        add_entry(kind, block, slot, 0, GATE);
      else
        gate_ref := free_gate();
        gate[gate_ref].valid := true;
        gate[gate_ref].deadline := now + command_duration(code);
        add_entry(kind, block, slot, now + command_duration(code), gate_ref);
      end;
      entered := entered + 1;
    end;

    if GATE_LAG != 0 then gate_late := gate_edge; end;
    if tick then now := now + 1; end;
    if pops_out = 0 then
      undefine group;
      for b: block_t do popped[b] := false; listed[b] := false; end;
    end;
  end;
end;

-- ============================================================================
-- Walk and prefetch, between cycles
-- ============================================================================

-- The walk lists a block whose level entry shows the group's deadline. Its
-- read sees the level as the clock edge left it, with every update already
-- applied, which stands for the check against the level's pipeline.
ruleset block: block_t do
  rule "walk lists a block"
    pops_out > 0 & !listed[block] & !popped[block]
    & level[block].valid & level[block].deadline = group
  ==>
  begin
    listed[block] := true;
  end;
end;

-- A prefetch takes any free MSHR while no EXPIRE waits for one. The walk
-- lists a block whose level entry shows a deadline later than the group's,
-- or any deadline between groups, and the prefetch carries that deadline.
ruleset block: block_t do
  rule "prefetch taken"
    prefetches > 0 & line_of(block) = WAYS & mshr_of(block) = MSHRS
    & wait_of(block) = WAITS & !(EXPIRE_FIRST & expire_waiting())
    & free_mshr_for(true) != MSHRS
    & level[block].valid & (pops_out = 0 | level[block].deadline > group)
  ==>
  var index: mshr_t;
  begin
    prefetches := prefetches - 1;
    index := free_mshr_for(true);
    open_mshr(index, block, true, true, 0);
    mshr[index].listed := level[block].deadline;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "ownership: no line beside a writeback of the block"
  forall way: way_t do
    (line[way].valid & wb[0].valid) -> line[way].block != wb[0].block
  endforall;

invariant "ownership: the owning copy holds the executed value"
  forall block: block_t do
    owner_holds_truth(block)
  endforall;

invariant "O4: no read of a block while its writeback is outstanding"
  forall index: mshr_t do
    (mshr[index].state = M_READ | mshr[index].state = M_FILLED
     | mshr[index].state = M_HELD)
      -> wb_of(mshr[index].block) = WB_ENTRIES
  endforall;

invariant "read IDs: no new read under an ID whose read is still out"
  forall index: mshr_t do
    reads[index] <= 1
  endforall;

invariant "holds: every hold ends once, by join, give-up or epoch"
  PREFETCHES - prefetches = hold_ends + open_holds();

invariant "O8: every START ends once"
  starts = stops + expired + armed_count();

-- W1 would hold the parked operation behind the retried one, and W3 the
-- retried one behind the replay
invariant "W1 to W3: no retried operation older than a parked one of its block"
  forall older: win_t do forall younger: win_t do
    (older < younger & younger < window_count
     & window[older].block = window[younger].block
     & window[older].state = RETRIED)
      -> (window[younger].state != PARKED & window[younger].state != REPLAY)
  endforall endforall;

invariant "ownership: a waiting EXPIRE's block has no line and no MSHR"
  forall index: wait_t do
    expire_wait[index].valid
      -> (line_of(expire_wait[index].block) = WAYS
          & mshr_of(expire_wait[index].block) = MSHRS)
  endforall;

invariant "parking: a parked operation has an MSHR, a waiting entry or a notice"
  forall win: win_t do
    (win < window_count & window[win].state = PARKED)
      -> (mshr_of(window[win].block) != MSHRS | wait_of(window[win].block) != WAITS
          | (notice.valid & notice.block = window[win].block))
  endforall;

invariant "O6: no hidden or stale level entry at quiescence"
  quiescent() -> heap_matches();

liveness "every operation completes and every timer expires"
  quiescent() & now = NOW_MAX & armed_count() = 0 & entered = OPS;

-- ============================================================================
-- Cases that must be reached
-- ============================================================================

cover "two pops of one deadline out, one EXPIRE parked"
  pops_out = POPS
  & exists win: win_t do
      win < window_count & window[win].kind = EXPIRE & window[win].state = PARKED
    endexists;

cover "entry hidden while its block holds a live timer"
  exists win: win_t do
    win < window_count & window[win].kind = EXPIRE & window[win].state = PARKED
    & !level[window[win].block].valid
    & live(window[win].block)
  endexists;

cover "insert of deadline T behind a parked EXPIRE of T"
  exists older: win_t do exists younger: win_t do
    older < younger & younger < window_count
    & window[older].kind = EXPIRE & window[older].state = PARKED
    & window[younger].kind != EXPIRE & window[younger].kind != STOP
    & window[younger].block = window[older].block
    & window[younger].deadline = window[older].deadline
  endexists endexists;

cover "STOP behind an EXPIRE of its block"
  exists older: win_t do exists younger: win_t do
    older < younger & younger < window_count
    & window[older].kind = EXPIRE & window[younger].kind = STOP
    & window[younger].block = window[older].block
  endexists endexists;

cover "two operations of one block in the leaf cache pipeline"
  tag_stage.valid & write_stage.valid & tag_stage.block = write_stage.block;

-- with an MSHR for each block these two need two commands
cover "two retried operations of one block"
  (OPS < 2 & MSHRS >= BLOCKS)
  | exists older: win_t do exists younger: win_t do
    older < younger & younger < window_count
    & window[older].state = RETRIED & window[younger].state = RETRIED
    & window[younger].block = window[older].block
  endexists endexists;

cover "operation retried on a line pinned for replays"
  (OPS < 2 & MSHRS >= BLOCKS)
  | exists win: win_t do
    win < window_count & window[win].state = RETRIED
    & pinned(window[win].block)
  endexists;

cover "group outstanding across a tick"
  pops_out > 0 & now > group;

cover "block listed by the walk during a group"
  exists block: block_t do listed[block] & pops_out > 0 endexists;

-- An EXPIRE waits only where one MSHR cannot serve both blocks, so the
-- default instance, with an MSHR for each block, leaves these out
cover "EXPIRE waiting for an MSHR"
  MSHRS >= BLOCKS | expire_waiting();

cover "operation merged into a waiting EXPIRE"
  MSHRS >= BLOCKS
  | exists index: wait_t do
      expire_wait[index].valid & expire_wait[index].parked > 1
    endexists;

cover "prefetched fill held while an EXPIRE waits"
  MSHRS >= BLOCKS | PREFETCHES = 0 | (expire_waiting() & held_count() > 0);

cover "hold of the decided group kept while an EXPIRE waits"
  MSHRS >= BLOCKS | PREFETCHES = 0
  | (expire_waiting()
     & exists index: mshr_t do is_hold(index) & decided_hold(index) endexists);

cover "hold given up while its read is out"
  MSHRS >= BLOCKS | PREFETCHES = 0 | !GIVE_UP
  | exists index: mshr_t do is_hold(index) & mshr[index].drop endexists;

cover "hold given up for a command"
  MSHRS >= BLOCKS | PREFETCHES = 0 | !GIVE_UP | seen = SEEN_COMMAND_GIVE_UP;

cover "two holds of different listed deadlines open at once"
  MSHRS < BLOCKS | PREFETCHES < 2
  | exists first: mshr_t do exists second: mshr_t do
      is_hold(first) & is_hold(second) & mshr[first].listed < mshr[second].listed
    endexists endexists;

cover "join and give-up meet on one hold"
  MSHRS >= BLOCKS | PREFETCHES = 0 | !GIVE_UP | !JOIN_WINS | seen = SEEN_GIVE_UP_MET;

cover "join and epoch meet on one hold"
  PREFETCHES = 0 | !JOIN_WINS | !EPOCH | seen = SEEN_EPOCH_MET;

cover "join keeps the read of a hold given up while reading"
  MSHRS >= BLOCKS | PREFETCHES = 0 | !GIVE_UP | seen = SEEN_MARK_JOINED;
