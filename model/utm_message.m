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
  PREFETCHES   : 1;
  MEM_ERRORS   : 1;
  CHANNEL      : 6;

  -- RES_RETRY answers every younger issued operation of the block
  RETRY_SHADOW : true;

type
  block_t   : 0..BLOCKS-1;
  way_t     : 0..WAYS-1;
  mshr_t    : 0..MSHRS-1;
  wb_t      : 0..WB_ENTRIES-1;
  win_t     : 0..WINDOW-1;
  seq_t     : 0..OPS;
  count_t   : 0..WINDOW;
  fill_t    : 0..CHANNEL;
  deadline_t: 0..1;
  tally_t   : 0..OPS;

  state_e   : enum { FREE, RESERVED, ARMED };
  kind_e    : enum { HARVEST, START, STOP, RESTART, EXPIRE };
  slot_e    : enum { WAITING, ISSUED, PARKED, RETRIED, REPLAY };
  result_e  : enum { RES_DONE, RES_PARKED, RES_RETRY, FILL_NOTICE };
  mshr_e    : enum { M_IDLE, M_WAIT_WB, M_READ, M_FILLED };

  entry_t : record
    state    : state_e;
    deadline : deadline_t;
  end;

  -- entries are kept in window order, oldest first
  window_entry_t : record
    kind     : kind_e;
    block    : block_t;
    state    : slot_e;
    executed : boolean;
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
    state  : mshr_e;
    block  : block_t;
    held   : boolean;
    parked : count_t;
    data   : entry_t;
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
  reference    : array [block_t] of entry_t;

  op_queue     : array [0..CHANNEL-1] of op_msg_t;
  op_count     : fill_t;
  result_queue : array [0..CHANNEL-1] of result_msg_t;
  result_count : fill_t;

  line         : array [way_t] of line_t;
  mshr         : array [mshr_t] of mshr_entry_t;
  wb           : array [wb_t] of wb_entry_t;
  fenced       : array [block_t] of boolean;
  shadow       : array [block_t] of count_t;

  memory       : array [block_t] of entry_t;
  prefetches   : 0..PREFETCHES;
  mem_errors   : 0..MEM_ERRORS;

  -- endings of every START, for O8
  truth        : array [block_t] of entry_t;
  starts       : tally_t;
  stops        : tally_t;
  expired      : tally_t;
  lost         : tally_t;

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

function armed_count(): tally_t;
var count: tally_t; value: entry_t;
begin
  count := 0;
  for block: block_t do
    value := owner_copy(block);
    if value.state = ARMED then count := count + 1; end;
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
  result_queue[result_count].block  := block;
  result_queue[result_count].parked := parked;
  result_count := result_count + 1;
end;

procedure push_op(marker: boolean; win: win_t; replay: boolean; block: block_t);
begin
  assert op_count < CHANNEL "op channel overflow";
  op_queue[op_count].marker := marker;
  if marker then
    undefine op_queue[op_count].win;
  else
    op_queue[op_count].win := win;
  end;
  op_queue[op_count].replay := replay;
  op_queue[op_count].block  := block;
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
  undefine mshr[index].parked;
  undefine mshr[index].data;
end;

procedure open_mshr(index: mshr_t; block: block_t; held: boolean; parked: count_t);
begin
  mshr[index].block  := block;
  mshr[index].held   := held;
  mshr[index].parked := parked;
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

-- fill error or failed writeback: the block is fenced and its waiters replay
procedure fail_fill(index: mshr_t);
begin
  push_result(FILL_NOTICE, 0, mshr[index].block, mshr[index].parked);
  free_mshr(index);
end;

procedure retry(win: win_t; block: block_t);
begin
  if RETRY_SHADOW then shadow[block] := shadow[block] + 1; end;
  push_result(RES_RETRY, win, block, 0);
end;

-- O1 and data checks, then the write
procedure execute(win: win_t; way: way_t);
var before: entry_t; after: entry_t;
begin
  alias entry: window[win] do
    for other: win_t do
      if other < win & window[other].block = entry.block then
        assert window[other].executed "O1: operation executed ahead of an older one";
      end;
    end;
    before := line[way].data;
    assert before = truth[entry.block] "data: operation saw a value other than in window order";
    after := apply(entry.kind, before);
    if entry.kind = START & after.state = ARMED then starts := starts + 1; end;
    if entry.kind = STOP & before.state = ARMED then stops := stops + 1; end;
    if entry.kind = EXPIRE & before.state = ARMED & after.state = FREE then
      expired := expired + 1;
    end;
    if after != before then
      line[way].data  := after;
      line[way].dirty := true;
    end;
    truth[entry.block] := after;
    entry.executed := true;
  end;
end;

-- A fenced operation reads and writes nothing, so it may complete ahead of
-- an older operation of its block that is still parked.
procedure execute_fenced(win: win_t);
begin
  alias entry: window[win] do
    -- the response of a START was sent at window entry, so its timer ends as LOST
    if entry.kind = START then starts := starts + 1; lost := lost + 1; end;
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
  for block: block_t do
    reference[block].state := FREE;  reference[block].deadline := 0;
    memory[block].state    := FREE;  memory[block].deadline    := 0;
    truth[block].state     := FREE;  truth[block].deadline     := 0;
    fenced[block] := false;
    shadow[block] := 0;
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
  starts := 0; stops := 0; expired := 0; lost := 0;
end;

-- ============================================================================
-- Commands and root
-- ============================================================================

-- STARTs come from the stash, so only a RESERVED slot gets one. At most one
-- EXPIRE is outstanding.
ruleset kind: kind_e; block: block_t do
  rule "enter"
    entered < OPS & window_count < WINDOW
    & (kind != START | reference[block].state = RESERVED)
    & (kind != HARVEST | reference[block].state = FREE)
    & (kind != EXPIRE
       | !(exists win: win_t do win < window_count & window[win].kind = EXPIRE endexists))
  ==>
  begin
    window[window_count].kind     := kind;
    window[window_count].block    := block;
    window[window_count].state    := WAITING;
    window[window_count].executed := false;
    window_count := window_count + 1;
    reference[block] := apply(kind, reference[block]);
    entered := entered + 1;
  end;
end;

ruleset block: block_t do
  rule "prefetch"
    prefetches < PREFETCHES & !fenced[block]
    & line_of(block) = WAYS & mshr_of(block) = MSHRS
    & free_mshr_for(true) != MSHRS
  ==>
  begin
    open_mshr(free_mshr_for(true), block, true, 0);
    prefetches := prefetches + 1;
  end;
end;

-- ============================================================================
-- Window
-- ============================================================================

-- oldest operation that may issue: parked operations of a block replay first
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
              if entry.state != REPLAY & window[other].state = REPLAY then eligible := false; end;
              if other < win
                 & (window[other].state = PARKED | window[other].state = RETRIED
                    | window[other].state = REPLAY) then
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

rule "window issue"
  issue_candidate() != WINDOW & op_count < CHANNEL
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

rule "lcache operation"
  op_count > 0
==>
var way: 0..WAYS; index: 0..MSHRS; block: block_t; win: win_t; replay: boolean;
begin
  block  := op_queue[0].block;
  replay := op_queue[0].replay;

  if op_queue[0].marker then
    shadow[block] := shadow[block] - 1;
  else
    win := op_queue[0].win;
    if fenced[block] then
      execute_fenced(win);
      push_result(RES_DONE, win, block, 0);

    elsif RETRY_SHADOW & shadow[block] > 0 & !replay then
      retry(win, block);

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
        index := mshr_of(block);
        if index != MSHRS then
          mshr[index].parked := mshr[index].parked + 1;
          push_result(RES_PARKED, win, block, 0);
        else
          index := free_mshr_for(window[win].kind = EXPIRE);
          if index != MSHRS then
            open_mshr(index, block, window[win].kind = EXPIRE, 1);
            push_result(RES_PARKED, win, block, 0);
          else
            retry(win, block);
          end;
        end;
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

ruleset index: mshr_t; okay: boolean do
  rule "memory read response"
    mshr[index].state = M_READ & (okay | mem_errors < MEM_ERRORS)
  ==>
  begin
    if okay then
      mshr[index].data  := memory[mshr[index].block];
      mshr[index].state := M_FILLED;
    else
      mem_errors := mem_errors + 1;
      fenced[mshr[index].block] := true;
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
      -- the timers in the entry are delivered as LOST and software zeroes the block
      mem_errors := mem_errors + 1;
      fenced[block] := true;
      if wb[entry].data.state = ARMED then lost := lost + 1; end;
      memory[block].state    := FREE;
      memory[block].deadline := 0;
      truth[block] := memory[block];
    end;
    wb[entry].valid := false;
    undefine wb[entry].block;
    undefine wb[entry].data;

    index := mshr_of(block);
    if index != MSHRS then
      assert mshr[index].state = M_WAIT_WB "O4: fill of a block issued during its writeback";
      if okay then
        mshr[index].state := M_READ;
      else
        fail_fill(index);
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
  starts = stops + expired + lost + armed_count();

liveness "every operation completes"
  op_count = 0 & result_count = 0 & window_count = 0;
