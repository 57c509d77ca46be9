-- ============================================================================
-- utm_message.m
-- Window and leaf cache protocol at message level
-- ============================================================================

const
  BLOCKS       : 2;
  WAYS         : 1;
  MSHRS        : 2;
  MSHR_HELD    : 1;
  WB_ENTRIES   : 1;
  WINDOW       : 3;
  OPS          : 4;
  CLEARS       : 1;
  PREFETCHES   : 1;
  MEM_ERRORS   : 1;
  CLEAR_ERRORS : 1;
  CHANNEL      : 6;

  -- only the oldest operation of a block in the window is issued
  ISSUE_OLDEST          : true;
  -- RES_RETRY answers every younger issued operation of the block. With
  -- ISSUE_OLDEST no such operation exists, so the shadow is left out.
  RETRY_SHADOW          : false;
  -- a retried operation is issued again only after every operation of its
  -- block issued after it has returned its result (matters without
  -- ISSUE_OLDEST)
  REISSUE_AFTER_YOUNGER : true;
  -- software writes FENCE_CLEAR only while no result is on its way to the
  -- window, because it reacts to the fill error far later than a result
  -- takes to arrive (needed without ISSUE_OLDEST)
  CLEAR_AFTER_RESULTS   : false;
  -- a fence clear acts only on a block that was fenced when it entered
  CLEAR_FENCE_AT_ENTRY  : true;
  -- a failed fill, or a failed writeback that a fill waits for, sends a notice
  ERROR_NOTICE          : true;
  -- a write error cancels the fill that waits for it
  WB_ERROR_CANCELS_FILL : true;
  -- a fence cancels a prefetch of the block that nothing has joined, also
  -- one that waits for the failed writeback
  FENCE_CANCELS_PREFETCH : true;

type
  block_t   : scalarset(BLOCKS);
  way_t     : 0..WAYS-1;
  mshr_t    : 0..MSHRS-1;
  wb_t      : 0..WB_ENTRIES-1;
  win_t     : 0..WINDOW;
  seq_t     : 0..OPS;
  count_t   : 0..WINDOW+1;
  fill_t    : 0..CHANNEL;
  deadline_t: 0..1;
  -- live timers less endings, negative only after an ending too many
  balance_t : -2..OPS;
  tally_t   : 0..OPS;

  state_e   : enum { FREE, RESERVED, ARMED };
  kind_e    : enum { HARVEST, START, STOP, RESTART, EXPIRE, FENCE_CLEAR };
  slot_e    : enum { WAITING, ISSUED, PARKED, RETRIED, REPLAY };
  result_e  : enum { RES_DONE, RES_PARKED, RES_RETRY, FILL_NOTICE };
  mshr_e    : enum { M_IDLE, M_WAIT_WB, M_READ, M_FILLED };

  entry_t : record
    state    : state_e;
    deadline : deadline_t;
  end;

  -- entries are kept in window order, oldest first; the last entry is held
  -- for a fence clear
  window_entry_t : record
    kind     : kind_e;
    block    : block_t;
    state    : slot_e;
    executed : boolean;
    fenced   : boolean;   -- fence state at entry, FENCE_CLEAR only
  end;

  op_msg_t : record
    marker : boolean;     -- the window has seen one RES_RETRY of the block
    win    : win_t;
    replay : boolean;
    block  : block_t;
  end;

  result_msg_t : record
    result : result_e;
    win    : win_t;
    block  : block_t;
    parked : count_t;
  end;

  line_t : record
    valid : boolean;
    block : block_t;
    data  : entry_t;
    dirty : boolean;
    pin   : count_t;
  end;

  mshr_entry_t : record
    state    : mshr_e;
    block    : block_t;
    held     : boolean;
    prefetch : boolean;
    parked   : count_t;
    data     : entry_t;
  end;

  wb_entry_t : record
    valid : boolean;
    block : block_t;
    data  : entry_t;
  end;

var
  window       : array [win_t] of window_entry_t;
  window_count : count_t;
  entered      : seq_t;
  clears       : 0..CLEARS;

  op_queue     : array [0..CHANNEL-1] of op_msg_t;
  op_count     : fill_t;
  result_queue : array [0..CHANNEL-1] of result_msg_t;
  result_count : fill_t;

  line         : array [way_t] of line_t;
  mshr         : array [mshr_t] of mshr_entry_t;
  wb           : array [wb_t] of wb_entry_t;
  fenced       : array [block_t] of boolean;
  shadow       : array [block_t] of count_t;

  -- allocator view, changed only by leaf results and fence notices
  free_count   : array [block_t] of 0..1;
  stash        : array [block_t] of boolean;

  memory       : array [block_t] of entry_t;
  unzeroed     : array [block_t] of boolean;
  prefetches   : 0..PREFETCHES;
  mem_errors   : 0..MEM_ERRORS;
  clear_errors : 0..CLEAR_ERRORS;

  -- value of every slot in execution order, and STARTs less their endings
  truth        : array [block_t] of entry_t;
  open_starts  : balance_t;

-- ============================================================================
-- Helpers
-- ============================================================================

-- START arms the slot at the popped deadline 0, RESTART moves it to the other
-- value, and EXPIRE pops deadline 0
function apply(kind: kind_e; value: entry_t): entry_t;
var result: entry_t;
begin
  result := value;
  switch kind
  case HARVEST:
    if value.state = FREE then result.state := RESERVED; end;
  case START:
    if value.state = RESERVED then result.state := ARMED; result.deadline := 0; end;
  case STOP:
    if value.state = ARMED then result.state := FREE; result.deadline := 0; end;
  case RESTART:
    if value.state = ARMED then result.deadline := 1 - value.deadline; end;
  case EXPIRE:
    if value.state = ARMED & value.deadline = 0 then
      result.state := FREE; result.deadline := 0;
    end;
  case FENCE_CLEAR:
    result.state := FREE; result.deadline := 0;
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

function wb_of(block: block_t): 0..WB_ENTRIES;
begin
  for index: wb_t do
    if wb[index].valid & wb[index].block = block then return index; end;
  end;
  return WB_ENTRIES;
end;

-- line, else writeback entry, else memory
function owner_copy(block: block_t): entry_t;
var way: 0..WAYS; index: 0..WB_ENTRIES;
begin
  way := line_of(block);
  if way != WAYS then return line[way].data; end;
  index := wb_of(block);
  if index != WB_ENTRIES then return wb[index].data; end;
  return memory[block];
end;

function owner_holds_truth(block: block_t): boolean;
var value: entry_t;
begin
  value := owner_copy(block);
  return value = truth[block];
end;

-- live timers: armed slots and STARTs answered but not yet written
function live_count(): tally_t;
var count: tally_t;
begin
  count := 0;
  for block: block_t do
    if truth[block].state = ARMED then count := count + 1; end;
  end;
  for win: win_t do
    if win < window_count then
      if window[win].kind = START & !window[win].executed then count := count + 1; end;
    end;
  end;
  return count;
end;

function clear_holds(block: block_t): boolean;
begin
  return exists win: win_t do
    win < window_count & window[win].kind = FENCE_CLEAR & window[win].block = block
  endexists;
end;

function notice_pending(block: block_t): boolean;
begin
  return exists index: 0..CHANNEL-1 do
    index < result_count & result_queue[index].result = FILL_NOTICE
    & result_queue[index].block = block
  endexists;
end;

function window_holds(kind: kind_e; block: block_t): boolean;
begin
  return exists win: win_t do
    win < window_count & window[win].kind = kind
    & (kind = EXPIRE | kind = FENCE_CLEAR | window[win].block = block)
  endexists;
end;

function command_entries(): count_t;
var count: count_t;
begin
  count := 0;
  for win: win_t do
    if win < window_count & window[win].kind != FENCE_CLEAR then count := count + 1; end;
  end;
  return count;
end;

procedure push_result(result: result_e; win: win_t; block: block_t; parked: count_t);
begin
  assert result_count < CHANNEL "result channel overflow";
  result_queue[result_count].result := result;
  if result = FILL_NOTICE then
    undefine result_queue[result_count].win;
  else
    result_queue[result_count].win := win;
  end;
  result_queue[result_count].block := block;
  if result = FILL_NOTICE then
    result_queue[result_count].parked := parked;
  else
    undefine result_queue[result_count].parked;
  end;
  result_count := result_count + 1;
end;

procedure push_op(marker: boolean; win: win_t; replay: boolean; block: block_t);
begin
  assert op_count < CHANNEL "op channel overflow";
  op_queue[op_count].marker := marker;
  if marker then
    undefine op_queue[op_count].win;
    undefine op_queue[op_count].replay;
  else
    op_queue[op_count].win    := win;
    op_queue[op_count].replay := replay;
  end;
  op_queue[op_count].block := block;
  op_count := op_count + 1;
end;

procedure pop_op();
begin
  for index: 0..CHANNEL-2 do
    if index + 1 < op_count then op_queue[index] := op_queue[index + 1]; end;
  end;
  op_count := op_count - 1;
  undefine op_queue[op_count];
end;

procedure pop_result();
begin
  for index: 0..CHANNEL-2 do
    if index + 1 < result_count then result_queue[index] := result_queue[index + 1]; end;
  end;
  result_count := result_count - 1;
  undefine result_queue[result_count];
end;

-- close the gap and renumber the messages that name younger entries
procedure remove_entry(win: win_t);
begin
  for index: win_t do
    if index >= win & index + 1 < window_count then window[index] := window[index + 1]; end;
  end;
  window_count := window_count - 1;
  undefine window[window_count];
  for index: 0..CHANNEL-1 do
    if index < op_count & !op_queue[index].marker then
      if op_queue[index].win > win then op_queue[index].win := op_queue[index].win - 1; end;
    end;
    if index < result_count & result_queue[index].result != FILL_NOTICE then
      if result_queue[index].win > win then
        result_queue[index].win := result_queue[index].win - 1;
      end;
    end;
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
end;

procedure open_mshr(index: mshr_t; block: block_t; held: boolean; prefetch: boolean;
                    parked: count_t);
begin
  mshr[index].block    := block;
  mshr[index].held     := held;
  mshr[index].prefetch := prefetch;
  mshr[index].parked   := parked;
  if wb_of(block) != WB_ENTRIES then
    mshr[index].state := M_WAIT_WB;
  else
    mshr[index].state := M_READ;
  end;
end;

-- a command may open an MSHR while fewer than MSHRS - MSHR_HELD are its own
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

-- the allocator drops the block's free count and its stash slots
procedure fence(block: block_t);
begin
  fenced[block]     := true;
  free_count[block] := 0;
  stash[block]      := false;
end;

-- fill error or failed writeback: the block is fenced and its waiters replay
procedure fail_fill(index: mshr_t);
begin
  if ERROR_NOTICE then
    push_result(FILL_NOTICE, 0, mshr[index].block, mshr[index].parked);
  end;
  free_mshr(index);
end;

procedure retry(win: win_t; block: block_t);
begin
  if RETRY_SHADOW then shadow[block] := shadow[block] + 1; end;
  push_result(RES_RETRY, win, block, 0);
end;

procedure check_order(win: win_t);
begin
  for other: win_t do
    if other < win & window[other].block = window[win].block then
      assert window[other].executed "O1: operation executed ahead of an older one";
    end;
  end;
end;

-- a LOST event ends the live timer held in value
procedure deliver_lost(block: block_t; value: entry_t);
begin
  assert truth[block].state = ARMED "O8: LOST event for a timer that has already ended";
  assert value = truth[block] "data: LOST event from a copy other than the timer's own";
  open_starts := open_starts - 1;
  truth[block].state    := FREE;
  truth[block].deadline := 0;
end;

-- O1 and data checks, then the write and the allocator's notices
procedure execute(win: win_t; way: way_t);
var before: entry_t; after: entry_t;
begin
  alias entry: window[win] do
    check_order(win);
    assert !fenced[entry.block] "fence: operation touched the data of a fenced block";
    before := line[way].data;
    assert before = truth[entry.block] "data: operation saw a value other than in window order";
    if entry.kind = START then
      assert before.state = RESERVED "O8: START write met a slot that is not RESERVED";
    end;
    after := apply(entry.kind, before);
    if entry.kind = STOP & before.state = ARMED then open_starts := open_starts - 1; end;
    if entry.kind = EXPIRE & before.state = ARMED & after.state = FREE then
      open_starts := open_starts - 1;
    end;
    if entry.kind = HARVEST & after.state = RESERVED then stash[entry.block] := true; end;
    if after.state = FREE then free_count[entry.block] := 1; end;
    if after.state != FREE then free_count[entry.block] := 0; end;
    if after != before then
      line[way].data  := after;
      line[way].dirty := true;
    end;
    truth[entry.block] := after;
    entry.executed := true;
  end;
end;

-- an operation of a fenced block reads and writes nothing
procedure execute_fenced(win: win_t);
begin
  alias entry: window[win] do
    if ISSUE_OLDEST then check_order(win); end;
    -- the response of a START was sent at window entry, so its timer ends as LOST
    if entry.kind = START then open_starts := open_starts - 1; end;
    entry.executed := true;
  end;
end;

-- every ARMED entry leaves as LOST, then the block is FREE and unfenced
procedure execute_clear(win: win_t; way: way_t);
var before: entry_t; after: entry_t;
begin
  alias entry: window[win] do
    check_order(win);
    before := line[way].data;
    if before.state = ARMED then
      deliver_lost(entry.block, before);
    else
      assert truth[entry.block].state != ARMED "O8: fence clear missed a frozen timer";
    end;
    after := apply(FENCE_CLEAR, before);
    if after != before then
      line[way].data  := after;
      line[way].dirty := true;
    end;
    truth[entry.block] := after;
    fenced[entry.block]     := false;
    free_count[entry.block] := 1;
    entry.executed := true;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  undefine window;
  window_count := 0;
  entered := 0;
  clears  := 0;
  for block: block_t do
    memory[block].state := FREE;  memory[block].deadline := 0;
    truth[block].state  := FREE;  truth[block].deadline  := 0;
    fenced[block]     := false;
    unzeroed[block]   := false;
    shadow[block]     := 0;
    free_count[block] := 1;
    stash[block]      := false;
  end;
  undefine op_queue;
  op_count := 0;
  undefine result_queue;
  result_count := 0;
  for way: way_t do
    line[way].valid := false;
    undefine line[way].block;
    undefine line[way].data;
    undefine line[way].dirty;
    undefine line[way].pin;
  end;
  for index: mshr_t do
    mshr[index].state := M_IDLE;
    undefine mshr[index].block;
    undefine mshr[index].held;
    undefine mshr[index].prefetch;
    undefine mshr[index].parked;
    undefine mshr[index].data;
  end;
  for index: wb_t do
    wb[index].valid := false;
    undefine wb[index].block;
    undefine wb[index].data;
  end;
  prefetches := 0;
  mem_errors := 0;
  clear_errors := 0;
  open_starts := 0;
end;

-- ============================================================================
-- Commands, allocator, root and software
-- ============================================================================

-- A START takes its slot from the stash and is answered at entry. A HARVEST
-- goes to a block with a free count and no harvest under way. At most one
-- EXPIRE is outstanding.
ruleset kind: kind_e; block: block_t do
  rule "enter"
    kind != FENCE_CLEAR
    & entered < OPS & command_entries() < WINDOW
    & (kind != START | stash[block])
    & (kind != HARVEST | (free_count[block] = 1 & !window_holds(HARVEST, block)))
    & (kind != EXPIRE | !window_holds(EXPIRE, block))
  ==>
  begin
    window[window_count].kind     := kind;
    window[window_count].block    := block;
    window[window_count].state    := WAITING;
    window[window_count].executed := false;
    undefine window[window_count].fenced;
    window_count := window_count + 1;
    if kind = START then
      stash[block] := false;
      open_starts := open_starts + 1;
    end;
    entered := entered + 1;
  end;
end;

-- Software zeroes a block fenced by a write error before it writes the clear
-- for it. Under CLEAR_FENCE_AT_ENTRY a clear of a block that is not fenced
-- completes at once and touches nothing, so software writes one only when
-- that rule is off and the clear can meet a later fence.
ruleset block: block_t do
  rule "fence clear write"
    clears < CLEARS & !window_holds(FENCE_CLEAR, block) & !unzeroed[block]
    & (fenced[block] | !CLEAR_FENCE_AT_ENTRY)
    & (!CLEAR_AFTER_RESULTS | result_count = 0)
  ==>
  begin
    window[window_count].kind     := FENCE_CLEAR;
    window[window_count].block    := block;
    window[window_count].state    := WAITING;
    window[window_count].executed := false;
    window[window_count].fenced   := fenced[block];
    window_count := window_count + 1;
    clears := clears + 1;
  end;

  rule "software zeroes a block"
    unzeroed[block]
  ==>
  begin
    assert truth[block].state != ARMED "O8: software zeroed a live timer";
    memory[block].state    := FREE;
    memory[block].deadline := 0;
    truth[block] := memory[block];
    unzeroed[block] := false;
  end;

  rule "prefetch"
    prefetches < PREFETCHES & !fenced[block]
    & line_of(block) = WAYS & mshr_of(block) = MSHRS
    & free_mshr_for(true) != MSHRS
  ==>
  begin
    open_mshr(free_mshr_for(true), block, true, true, 0);
    prefetches := prefetches + 1;
  end;
end;

-- ============================================================================
-- Window
-- ============================================================================

-- oldest operation that may issue: parked operations of a block replay first
function issue_candidate(): 0..WINDOW+1;
var eligible: boolean;
begin
  for win: win_t do
    if win < window_count then
      alias entry: window[win] do
        if entry.state = WAITING | entry.state = RETRIED | entry.state = REPLAY then
          eligible := true;
          for other: win_t do
            if other < window_count & other != win & window[other].block = entry.block then
              if ISSUE_OLDEST & other < win then eligible := false; end;
              if entry.state != REPLAY & window[other].state = REPLAY then eligible := false; end;
              if other < win
                 & (window[other].state = PARKED | window[other].state = RETRIED
                    | window[other].state = REPLAY) then
                eligible := false;
              end;
              if REISSUE_AFTER_YOUNGER & entry.state = RETRIED & other > win
                 & window[other].state = ISSUED then
                eligible := false;
              end;
            end;
          end;
          if eligible then return win; end;
        end;
      end;
    end;
  end;
  return WINDOW + 1;
end;

rule "window issue"
  issue_candidate() != WINDOW + 1 & op_count < CHANNEL
==>
var win: win_t;
begin
  win := issue_candidate();
  push_op(false, win, window[win].state = REPLAY, window[win].block);
  window[win].state := ISSUED;
end;

rule "window result"
  result_count > 0
==>
var message: result_msg_t; parked: count_t;
begin
  message := result_queue[0];
  pop_result();
  switch message.result
  case RES_DONE:
    assert window[message.win].state = ISSUED "RES_DONE for an operation not issued";
    assert window[message.win].executed "RES_DONE for an operation that did not run";
    remove_entry(message.win);
  case RES_PARKED:
    assert window[message.win].state = ISSUED "RES_PARKED for an operation not issued";
    window[message.win].state := PARKED;
  case RES_RETRY:
    assert window[message.win].state = ISSUED "RES_RETRY for an operation not issued";
    window[message.win].state := RETRIED;
    if RETRY_SHADOW then push_op(true, 0, false, message.block); end;
  case FILL_NOTICE:
    parked := 0;
    for win: win_t do
      if win < window_count & window[win].block = message.block & window[win].state = PARKED then
        window[win].state := REPLAY;
        parked := parked + 1;
      end;
    end;
    assert parked = message.parked "fill notice does not match the parked operations";
  end;
end;

-- ============================================================================
-- Leaf cache
-- ============================================================================

-- a miss opens an MSHR or parks on the open one; a fence clear takes a
-- command MSHR
procedure miss(win: win_t; block: block_t);
var index: 0..MSHRS;
begin
  index := mshr_of(block);
  if index != MSHRS then
    mshr[index].parked := mshr[index].parked + 1;
    push_result(RES_PARKED, win, block, 0);
  else
    index := free_mshr_for(window[win].kind = EXPIRE);
    if index != MSHRS then
      open_mshr(index, block, window[win].kind = EXPIRE, false, 1);
      push_result(RES_PARKED, win, block, 0);
    else
      retry(win, block);
    end;
  end;
end;

procedure clear_operation(win: win_t; block: block_t; replay: boolean);
var way: 0..WAYS;
begin
  way := line_of(block);
  if !replay then
    if !fenced[block] | (CLEAR_FENCE_AT_ENTRY & !window[win].fenced) then
      -- nothing to clear
      if ISSUE_OLDEST then check_order(win); end;
      window[win].executed := true;
      push_result(RES_DONE, win, block, 0);
    else
      assert way = WAYS "fence: a fenced block is resident";
      miss(win, block);
    end;
  elsif way = WAYS then
    -- the refill failed and the block stays fenced
    assert fenced[block] "fence clear replay missed a block that is not fenced";
    check_order(win);
    window[win].executed := true;
    push_result(RES_DONE, win, block, 0);
  else
    assert line[way].pin > 0 "replay reached a line without pins";
    execute_clear(win, way);
    line[way].pin := line[way].pin - 1;
    push_result(RES_DONE, win, block, 0);
  end;
end;

rule "lcache operation"
  op_count > 0
==>
var way: 0..WAYS; block: block_t; win: win_t; replay: boolean;
begin
  block := op_queue[0].block;

  if op_queue[0].marker then
    shadow[block] := shadow[block] - 1;
  else
    win    := op_queue[0].win;
    replay := op_queue[0].replay;
    if RETRY_SHADOW & shadow[block] > 0 & !replay then
      retry(win, block);

    elsif window[win].kind = FENCE_CLEAR then
      clear_operation(win, block, replay);

    elsif fenced[block] & line_of(block) = WAYS then
      execute_fenced(win);
      push_result(RES_DONE, win, block, 0);

    else
      way := line_of(block);
      if way != WAYS then
        if line[way].pin > 0 & !replay then
          retry(win, block);
        else
          assert !replay | line[way].pin > 0 "replay reached a line without pins";
          execute(win, way);
          if replay then line[way].pin := line[way].pin - 1; end;
          push_result(RES_DONE, win, block, 0);
        end;
      else
        assert !replay "replay missed";
        miss(win, block);
      end;
    end;
  end;
  pop_op();
end;

-- a filled block goes into a way with no pins, and a dirty victim needs a
-- free writeback entry
ruleset index: mshr_t; way: way_t do
  rule "install"
    mshr[index].state = M_FILLED
    & (!line[way].valid
       | (line[way].pin = 0
          & (!line[way].dirty | exists entry: wb_t do !wb[entry].valid endexists)))
  ==>
  var slot: wb_t;
  begin
    if line[way].valid & line[way].dirty then
      for entry: wb_t do
        if !wb[entry].valid then slot := entry; end;
      end;
      wb[slot].valid := true;
      wb[slot].block := line[way].block;
      wb[slot].data  := line[way].data;
    end;
    line[way].valid := true;
    line[way].block := mshr[index].block;
    line[way].data  := mshr[index].data;
    line[way].dirty := false;
    line[way].pin   := mshr[index].parked;
    push_result(FILL_NOTICE, 0, mshr[index].block, mshr[index].parked);
    free_mshr(index);
  end;
end;

-- ============================================================================
-- Memory, answering reads and writes in any order
-- ============================================================================

-- A fence clear has an error budget of its own, so that its refill can fail
-- after the error that fenced the block.
ruleset index: mshr_t; okay: boolean do
  rule "memory read response"
    mshr[index].state = M_READ
    & (okay | mem_errors < MEM_ERRORS
       | (fenced[mshr[index].block] & clear_errors < CLEAR_ERRORS))
  ==>
  begin
    if okay then
      mshr[index].data  := memory[mshr[index].block];
      mshr[index].state := M_FILLED;
    else
      if fenced[mshr[index].block] & clear_errors < CLEAR_ERRORS then
        clear_errors := clear_errors + 1;
      else
        mem_errors := mem_errors + 1;
      end;
      fence(mshr[index].block);
      fail_fill(index);
    end;
  end;
end;

ruleset entry: wb_t; okay: boolean do
  rule "memory write response"
    wb[entry].valid & (okay | mem_errors < MEM_ERRORS)
  ==>
  var block: block_t; index: 0..MSHRS;
  begin
    block := wb[entry].block;
    if okay then
      memory[block] := wb[entry].data;
    else
      -- the timer in the entry leaves as LOST, and memory keeps its old value
      -- until software zeroes the block
      mem_errors := mem_errors + 1;
      fence(block);
      unzeroed[block] := true;
      if wb[entry].data.state = ARMED then deliver_lost(block, wb[entry].data); end;
    end;
    wb[entry].valid := false;
    undefine wb[entry].block;
    undefine wb[entry].data;

    index := mshr_of(block);
    if index != MSHRS then
      assert mshr[index].state = M_WAIT_WB "O4: fill of a block issued during its writeback";
      if okay then
        mshr[index].state := M_READ;
      elsif mshr[index].prefetch & mshr[index].parked = 0 then
        if FENCE_CANCELS_PREFETCH then fail_fill(index); else mshr[index].state := M_READ; end;
      elsif WB_ERROR_CANCELS_FILL then
        fail_fill(index);
      else
        mshr[index].state := M_READ;
      end;
    end;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "ownership: one line per block"
  forall first: way_t do forall second: way_t do
    (first != second & line[first].valid & line[second].valid)
      -> line[first].block != line[second].block
  endforall endforall;

invariant "ownership: no line beside a writeback of the block"
  forall way: way_t do forall entry: wb_t do
    (line[way].valid & wb[entry].valid) -> line[way].block != wb[entry].block
  endforall endforall;

invariant "ownership: the owning copy holds the executed value"
  forall block: block_t do
    !fenced[block] -> owner_holds_truth(block)
  endforall;

invariant "data: a fill buffer holds the executed value"
  forall index: mshr_t do
    (mshr[index].state = M_FILLED & !fenced[mshr[index].block])
      -> mshr[index].data = truth[mshr[index].block]
  endforall;

invariant "O4: no read of a block while its writeback is outstanding"
  forall index: mshr_t do
    (mshr[index].state = M_READ | mshr[index].state = M_FILLED)
      -> wb_of(mshr[index].block) = WB_ENTRIES
  endforall;

invariant "O8: every START ends once"
  open_starts = live_count();

invariant "fence: a frozen timer stays intact in memory"
  forall block: block_t do
    (fenced[block] & truth[block].state = ARMED) -> memory[block] = truth[block]
  endforall;

invariant "fence: no writeback of a fenced block"
  forall block: block_t do
    fenced[block] -> wb_of(block) = WB_ENTRIES
  endforall;

invariant "fence: only a fence clear fills or holds a fenced block"
  forall block: block_t do
    (fenced[block] & (line_of(block) != WAYS | mshr_of(block) != MSHRS)) -> clear_holds(block)
  endforall;

invariant "O10: a stash slot is RESERVED in its block"
  forall block: block_t do
    stash[block] -> (!fenced[block] & truth[block].state = RESERVED)
  endforall;

invariant "progress: a parked operation has a fill or a notice on its way"
  forall win: win_t do
    (win < window_count & window[win].state = PARKED)
      -> (mshr_of(window[win].block) != MSHRS | notice_pending(window[win].block))
  endforall;

liveness "every operation completes"
  op_count = 0 & result_count = 0 & window_count = 0;

-- E13: the prefetch of an evicted dirty block waits for its writeback, which
-- can fail
cover "prefetch waiting for the writeback of its block"
  PREFETCHES = 0
  | exists index: mshr_t do
      mshr[index].state = M_WAIT_WB & mshr[index].prefetch & mshr[index].parked = 0
    endexists;
