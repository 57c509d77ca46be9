-- ============================================================================
-- utm_pipeline.m
-- Leaf cache pipeline and window, cycle by cycle
-- ============================================================================

const
  BLOCKS       : 2;
  WAYS         : 1;
  MSHRS        : 2;
  MSHR_HELD    : 1;
  WB_ENTRIES   : 1;
  WINDOW       : 3;
  OPS          : 4;

  -- retry records held at once
  RECORDS      : 3;
  -- cycles from an install until every RES_PARKED ahead of it has left
  NOTICE_DELAY : 2;

  -- an install counts the operation in the tag stage as in flight
  INSTALL_INTERLOCK : true;
  -- a filled block with a victim holds issue until the RAM is free
  INSTALL_PRIORITY  : true;

type
  block_t   : 0..BLOCKS-1;
  way_t     : 0..WAYS-1;
  mshr_t    : 0..MSHRS-1;
  wb_t      : 0..WB_ENTRIES-1;
  win_t     : 0..WINDOW-1;
  count_t   : 0..WINDOW;
  tally_t   : 0..OPS;
  deadline_t: 0..1;

  state_e   : enum { FREE, RESERVED, ARMED };
  kind_e    : enum { HARVEST, START, STOP, RESTART, EXPIRE };
  slot_e    : enum { WAITING, ISSUED, PARKED, RETRIED, REPLAY };
  verdict_e : enum { HIT, PARK, RETRY };
  record_e  : enum { R_PENDING, R_ANSWERED, R_SPENT };
  mshr_e    : enum { M_IDLE, M_WAIT_WB, M_READ, M_FILLED };

  entry_t : record
    state    : state_e;
    deadline : deadline_t;
  end;

  -- kept in window order, oldest first
  window_entry_t : record
    kind     : kind_e;
    block    : block_t;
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
    data    : entry_t;
  end;

  line_t : record
    valid    : boolean;
    block    : block_t;
    data     : entry_t;
    dirty    : boolean;
    pin      : count_t;
    inflight : 0..3;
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

  notice_t : record
    valid  : boolean;
    block  : block_t;
    parked : count_t;
    wait   : 0..NOTICE_DELAY;
  end;

  result_t : record
    valid   : boolean;
    win     : win_t;
    verdict : verdict_e;
  end;

  -- A retry record is answered once its RES_RETRY has reached the window,
  -- and spent by the first operation taken in a later cycle, which it still
  -- checks.
  record_t : record
    valid : boolean;
    block : block_t;
    win   : win_t;
    state : record_e;
  end;

  issue_t : record
    valid  : boolean;
    win    : win_t;
    replay : boolean;
  end;

var
  window       : array [win_t] of window_entry_t;
  window_count : count_t;
  entered      : tally_t;
  reference    : array [block_t] of entry_t;
  issued_last  : boolean;

  tag_stage    : stage_t;
  read_stage   : stage_t;
  write_stage  : stage_t;
  result       : result_t;
  notice       : notice_t;

  line         : array [way_t] of line_t;
  mshr         : array [mshr_t] of mshr_entry_t;
  wb           : array [wb_t] of wb_entry_t;
  retry_record : array [0..RECORDS-1] of record_t;
  issue_reg    : issue_t;
  taking       : issue_t;

  memory       : array [block_t] of entry_t;
  truth        : array [block_t] of entry_t;
  starts       : tally_t;
  stops        : tally_t;
  expired      : tally_t;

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

function owner_holds_truth(block: block_t): boolean;
var way: 0..WAYS; index: 0..WB_ENTRIES; value: entry_t;
begin
  way := line_of(block);
  index := wb_of(block);
  if way != WAYS then
    value := line[way].data;
  elsif index != WB_ENTRIES then
    value := wb[index].data;
  else
    value := memory[block];
  end;
  return value = truth[block];
end;

function armed_count(): tally_t;
var count: tally_t;
begin
  count := 0;
  for block: block_t do
    if truth[block].state = ARMED then count := count + 1; end;
  end;
  return count;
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

procedure clear_issue(var item: issue_t);
begin
  item.valid := false;
  undefine item.win;
  undefine item.replay;
end;

procedure clear_record(var item: record_t);
begin
  item.valid := false;
  undefine item.block;
  undefine item.win;
  undefine item.state;
end;

procedure remove_entry(win: win_t);
begin
  for index: win_t do
    if index >= win & index + 1 < window_count then window[index] := window[index + 1]; end;
  end;
  window_count := window_count - 1;
  undefine window[window_count];
  if tag_stage.valid & tag_stage.win > win then tag_stage.win := tag_stage.win - 1; end;
  if issue_reg.valid & issue_reg.win > win then issue_reg.win := issue_reg.win - 1; end;
  if taking.valid & taking.win > win then taking.win := taking.win - 1; end;
  for index: 0..RECORDS-1 do
    if retry_record[index].valid then
      if retry_record[index].win = win then
        clear_record(retry_record[index]);
      elsif retry_record[index].win > win then
        retry_record[index].win := retry_record[index].win - 1;
      end;
    end;
  end;
  if read_stage.valid & read_stage.win > win then read_stage.win := read_stage.win - 1; end;
  if write_stage.valid & write_stage.win > win then write_stage.win := write_stage.win - 1; end;
end;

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
              -- a retried operation goes again only after the younger
              -- operations issued behind it have their results
              if other > win & entry.state = RETRIED & window[other].state = ISSUED then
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
    case RETRY:
      window[result.win].state := RETRIED;
      for index: 0..RECORDS-1 do
        if retry_record[index].valid & retry_record[index].win = result.win
           & retry_record[index].state = R_PENDING then
          retry_record[index].state := R_ANSWERED;
        end;
      end;
    end;
  end;
  if notice.valid & notice.wait = 0 then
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
    undefine notice.wait;
  end;
end;

-- write stage: O1 and data checks, then the RAM write and the result
procedure write_step(var next_result: result_t);
var before: entry_t; after: entry_t;
begin
  next_result.valid := write_stage.valid;
  if write_stage.valid then
    next_result.win     := write_stage.win;
    next_result.verdict := write_stage.verdict;
    if write_stage.verdict = HIT then
      alias entry: window[write_stage.win] do
        for other: win_t do
          if other < write_stage.win & window[other].block = entry.block then
            assert window[other].executed "O1: operation executed ahead of an older one";
          end;
        end;
        assert line[write_stage.way].valid & line[write_stage.way].block = entry.block
          "ownership: way changed block under an operation";
        before := write_stage.data;
        assert before = truth[entry.block] "data: operation saw a value other than in window order";
        after := apply(entry.kind, before);
        if entry.kind = START & after.state = ARMED then starts := starts + 1; end;
        if entry.kind = STOP & before.state = ARMED then stops := stops + 1; end;
        if entry.kind = EXPIRE & before.state = ARMED & after.state = FREE then
          expired := expired + 1;
        end;
        if after != before then
          line[write_stage.way].data  := after;
          line[write_stage.way].dirty := true;
        end;
        line[write_stage.way].inflight := line[write_stage.way].inflight - 1;
        truth[entry.block] := after;
        entry.executed := true;
      end;
    end;
  else
    undefine next_result.win;
    undefine next_result.verdict;
  end;
end;

function shadowed(stage: stage_t): boolean;
begin
  if stage.replay then return false; end;
  for index: 0..RECORDS-1 do
    if retry_record[index].valid & retry_record[index].block = stage.block
       & retry_record[index].win != stage.win then
      return true;
    end;
  end;
  return false;
end;

-- A retry that no record gave leaves one, and the records spent by the
-- operation in the tag stage end after its check
procedure update_records(stage: stage_t; verdict: verdict_e; was_shadowed: boolean);
var placed: boolean;
begin
  for index: 0..RECORDS-1 do
    if retry_record[index].valid & retry_record[index].state = R_SPENT then
      clear_record(retry_record[index]);
    end;
  end;
  if verdict = RETRY & !was_shadowed then
    placed := false;
    for index: 0..RECORDS-1 do
      if !placed & !retry_record[index].valid then
        retry_record[index].valid := true;
        retry_record[index].block := stage.block;
        retry_record[index].win   := stage.win;
        retry_record[index].state := R_PENDING;
        placed := true;
      end;
    end;
    assert placed "no free retry record";
  end;
end;

-- tag stage verdict from the tables at the clock edge
procedure tag_step(var next_read: stage_t);
var way: 0..WAYS; index: 0..MSHRS; kind: kind_e;
begin
  next_read := tag_stage;
  if tag_stage.valid then
    kind := window[tag_stage.win].kind;
    way := line_of(tag_stage.block);
    if shadowed(tag_stage) then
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
      if index != MSHRS then
        mshr[index].parked := mshr[index].parked + 1;
        next_read.verdict := PARK;
      else
        index := free_mshr_for(kind = EXPIRE);
        if index != MSHRS then
          mshr[index].block  := tag_stage.block;
          mshr[index].held   := kind = EXPIRE;
          mshr[index].parked := 1;
          if wb_of(tag_stage.block) != WB_ENTRIES then
            mshr[index].state := M_WAIT_WB;
          else
            mshr[index].state := M_READ;
          end;
          next_read.verdict := PARK;
        else
          next_read.verdict := RETRY;
        end;
      end;
    end;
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
  issued_last := false;
  for block: block_t do
    reference[block].state := FREE;  reference[block].deadline := 0;
    memory[block].state    := FREE;  memory[block].deadline    := 0;
    truth[block].state     := FREE;  truth[block].deadline     := 0;
  end;
  clear_stage(tag_stage);
  clear_stage(read_stage);
  clear_issue(issue_reg);
  clear_issue(taking);
  for index: 0..RECORDS-1 do
    clear_record(retry_record[index]);
  end;
  clear_stage(write_stage);
  result.valid := false;
  undefine result.win;
  undefine result.verdict;
  notice.valid := false;
  undefine notice.block;
  undefine notice.parked;
  undefine notice.wait;
  for way: way_t do
    line[way].valid := false;
    undefine line[way].block;
    undefine line[way].data;
    undefine line[way].dirty;
    undefine line[way].pin;
    line[way].inflight := 0;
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
  starts := 0; stops := 0; expired := 0;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- Inputs of the cycle: an operation entering the window (kind, block) or none,
-- a read response for one MSHR or none, and a write response or none.
ruleset enter: boolean; kind: kind_e; block: block_t;
        read_answer: 0..MSHRS; write_answer: boolean; take: boolean do
  rule "cycle"
    (enter | (kind = HARVEST & block = 0))
    & (!enter | (entered < OPS & window_count < WINDOW
                 & (kind != START | reference[block].state = RESERVED)
                 & (kind != HARVEST | reference[block].state = FREE)
                 & (kind != EXPIRE
                    | !(exists win: win_t do win < window_count & window[win].kind = EXPIRE endexists))))
    & (read_answer = MSHRS | mshr[read_answer].state = M_READ)
    & (!write_answer | wb[0].valid)
  ==>
  var next_read: stage_t; next_result: result_t; candidate: 0..WINDOW;
      install: 0..MSHRS; victim: 0..WAYS; tag_block: block_t; freed: block_t;
      waiting: boolean; was_shadowed: boolean; took: boolean;
      start_inflight: array [way_t] of 0..3; start_pin: array [way_t] of count_t;
  begin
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
    if victim != WAYS then
      if INSTALL_INTERLOCK & victim != WAYS & tag_stage.valid then
        tag_block := tag_stage.block;
        if tag_block = mshr[install].block
           | (line[victim].valid & line[victim].block = tag_block) then
          victim := WAYS;
        end;
      end;
    end;

    -- The leaf cache takes the issue register in its slot. Records answered
    -- before this cycle are spent by that operation.
    took := take & issue_reg.valid & !issued_last
            & !(INSTALL_PRIORITY & waiting & victim = WAYS);
    if took then
      taking := issue_reg;
      for index: 0..RECORDS-1 do
        if retry_record[index].valid & retry_record[index].state = R_ANSWERED then
          retry_record[index].state := R_SPENT;
        end;
      end;
      clear_issue(issue_reg);
    end;

    -- The window loads its issue register from its state before this
    -- cycle's result, as a registered pick does
    if !issue_reg.valid then
      candidate := issue_candidate();
      if candidate != WINDOW then
        issue_reg.valid  := true;
        issue_reg.win    := candidate;
        issue_reg.replay := window[candidate].state = REPLAY;
        window[candidate].state := ISSUED;
      end;
    end;

    -- window takes last cycle's result and notice
    window_receive();

    -- leaf cache stages, oldest first
    write_step(next_result);
    write_stage := read_stage;
    if read_stage.valid & read_stage.verdict = HIT then
      write_stage.data := line[read_stage.way].data;
    end;
    was_shadowed := tag_stage.valid & shadowed(tag_stage);
    tag_step(next_read);
    if tag_stage.valid then
      update_records(tag_stage, next_read.verdict, was_shadowed);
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
      line[victim].valid := true;
      line[victim].block := mshr[install].block;
      line[victim].data  := mshr[install].data;
      line[victim].dirty := false;
      line[victim].pin   := mshr[install].parked;
      notice.valid  := true;
      notice.block  := mshr[install].block;
      notice.parked := mshr[install].parked;
      notice.wait   := NOTICE_DELAY;
      mshr[install].state := M_IDLE;
      undefine mshr[install].block;
      undefine mshr[install].held;
      undefine mshr[install].parked;
      undefine mshr[install].data;
    elsif notice.valid & notice.wait > 0 then
      notice.wait := notice.wait - 1;
    end;

    -- memory
    if read_answer != MSHRS then
      mshr[read_answer].data  := memory[mshr[read_answer].block];
      mshr[read_answer].state := M_FILLED;
    end;
    if write_answer then
      freed := wb[0].block;
      memory[freed] := wb[0].data;
      wb[0].valid := false;
      undefine wb[0].block;
      undefine wb[0].data;
      for index: mshr_t do
        if mshr[index].state = M_WAIT_WB & mshr[index].block = freed then
          mshr[index].state := M_READ;
        end;
      end;
    end;

    -- the leaf cache takes at most one operation every other cycle
    if took then
      tag_stage.valid  := true;
      tag_stage.win    := taking.win;
      tag_stage.replay := taking.replay;
      tag_stage.block  := window[taking.win].block;
      undefine tag_stage.verdict;
      undefine tag_stage.way;
      undefine tag_stage.data;
      clear_issue(taking);
      issued_last := true;
    else
      clear_stage(tag_stage);
      issued_last := false;
    end;

    if enter then
      window[window_count].kind     := kind;
      window[window_count].block    := block;
      window[window_count].state    := WAITING;
      window[window_count].executed := false;
      window_count := window_count + 1;
      reference[block] := apply(kind, reference[block]);
      entered := entered + 1;
    end;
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
    (mshr[index].state = M_READ | mshr[index].state = M_FILLED)
      -> wb_of(mshr[index].block) = WB_ENTRIES
  endforall;

invariant "O8: every START ends once"
  starts = stops + expired + armed_count();

liveness "every operation completes"
  window_count = 0 & !issue_reg.valid & !tag_stage.valid & !read_stage.valid & !write_stage.valid
  & !result.valid & !notice.valid;
