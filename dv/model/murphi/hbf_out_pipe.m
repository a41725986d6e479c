const
  LINES : 2;
  BLOCKS : 2;
  GATHER : 1;
  ANGLES : 2;
  PLACES : 3;
  READS : 2;
  WRITES : 2;
  ERRORS : 1;

  -- The rules as the unit implements them: a read whose address matched an
  -- earlier place when its own place was taken waits until the newest of
  -- those places has its write response, and a gather block is free once its
  -- block has taken a place. The default holds the gather block until the write
  -- response, the longest that the stall rule allows.
  RTL_GUARD : false;
  GATHER_UNTIL_RESPONSE : true;

  -- negative controls, each of which must make the check fail: no hazard
  -- guard, a descriptor written before the responses of its frame, and a read
  -- that waits for the oldest earlier place of its block instead of the newest
  GUARD : true;
  DESCRIPTOR_WAITS : true;
  OLDEST_MATCH : false;

type
  line_t : 0..LINES-1;
  part_t : 0..BLOCKS;
  block_t : 0..BLOCKS-1;
  depth_t : 0..BLOCKS;
  gather_t : 0..GATHER-1;
  angle_t : 0..ANGLES-1;
  event_t : 0..ANGLES;
  place_index_t : 0..PLACES-1;
  place_count_t : 0..PLACES;
  read_index_t : 0..READS-1;
  read_count_t : 0..READS;
  write_index_t : 0..WRITES-1;
  write_count_t : 0..WRITES;

  angles_t : array[angle_t] of boolean;

  content_t : record
    angles : angles_t;
    junk : boolean;
    flag : boolean;
  end;

  addr_t : record
    line : line_t;
    part : part_t;
  end;

  word_kind_t : enum { EVENT_START, SAMPLE, LINE_END, EVENT_END };

  word_t : record
    kind : word_kind_t;
    angle : angle_t;
    line : line_t;
    depth : depth_t;
    flag : boolean;
  end;

  stage_t : enum { WAIT_READ, READING, FORMED, WRITING };

  place_t : record
    header : boolean;
    addr : addr_t;
    angle : angle_t;
    flag : boolean;
    stage : stage_t;
    data : content_t;
    wait : boolean;
    wait_count : place_count_t;
  end;

  read_t : record
    addr : addr_t;
    data : content_t;
  end;

  write_t : record
    desc : boolean;
    addr : addr_t;
    data : content_t;
    committed : boolean;
    failed : boolean;
  end;

var
  -- stream source, one frame of ANGLES events
  source_events : event_t;
  source_running : boolean;
  source_depth : depth_t;
  source_line : line_t;
  source_lines : array[line_t] of boolean;
  source_end_pending : boolean;
  source_end_flag : boolean;
  stream_valid : boolean;
  stream_word : word_t;

  -- output unit
  out_in_event : boolean;
  out_angle : angle_t;
  out_next_depth : array[line_t] of depth_t;
  out_running : array[line_t] of boolean;
  out_read_error : array[angle_t] of array[line_t] of boolean;
  out_ended : array[angle_t] of boolean;
  out_released : event_t;
  gather_busy : array[line_t] of array[gather_t] of boolean;
  places : array[place_index_t] of place_t;
  place_count : place_count_t;
  desc_pending : boolean;
  desc_writing : boolean;
  desc_written : boolean;
  frame_write_error : boolean;

  -- DRAM slave
  reads : array[read_index_t] of read_t;
  read_count : read_count_t;
  writes : array[write_index_t] of write_t;
  write_count : write_count_t;
  memory : array[line_t] of array[part_t] of content_t;
  errors_left : 0..ERRORS;

  -- expected image
  expect_header : array[line_t] of angles_t;
  expect_blocks : array[line_t] of array[block_t] of angles_t;

function no_angles() : angles_t;
var a : angles_t;
begin
  for i : angle_t do a[i] := false; end;
  return a;
end;

function junk_content() : content_t;
var c : content_t;
begin
  c.angles := no_angles();
  c.junk := true;
  c.flag := false;
  return c;
end;

function zero_content() : content_t;
var c : content_t;
begin
  c.angles := no_angles();
  c.junk := false;
  c.flag := false;
  return c;
end;

function merge(old : content_t; p : place_t; read_error : boolean) : content_t;
var c : content_t;
begin
  c := old;
  if read_error then c := zero_content(); end;
  if !c.junk then
    assert !c.angles[p.angle] "angle added twice";
  end;
  c.angles[p.angle] := true;
  if p.header then c.flag := c.flag | p.flag | read_error; end;
  if c.junk then c.angles := no_angles(); end;
  return c;
end;

function direct(p : place_t) : content_t;
var c : content_t;
begin
  c := zero_content();
  c.angles[p.angle] := true;
  c.flag := p.header & p.flag;
  return c;
end;

function first_stage(s : stage_t) : place_count_t;
begin
  for i : place_index_t do
    if i < place_count then
      if places[i].stage = s then return i; end;
    end;
  end;
  return PLACES;
end;

function first_unwritten() : place_count_t;
begin
  for i : place_index_t do
    if i < place_count then
      if places[i].stage != WRITING then return i; end;
    end;
  end;
  return PLACES;
end;

function earlier_matches(n : place_index_t) : place_count_t;
var c : place_count_t;
begin
  c := 0;
  for i : place_index_t do
    if i < n then
      if places[i].addr = places[n].addr then c := c + 1; end;
    end;
  end;
  return c;
end;

function guarded(n : place_index_t) : boolean;
begin
  if RTL_GUARD & OLDEST_MATCH then
    return places[n].wait & earlier_matches(n) = places[n].wait_count;
  end;
  if RTL_GUARD then
    return places[n].wait
           & exists i : place_index_t do i < n & places[i].addr = places[n].addr end;
  end;
  for i : place_index_t do
    if i < n then
      if places[i].addr = places[n].addr then
        return GUARD;
      end;
    end;
  end;
  return false;
end;

function count_stage(s : stage_t) : place_count_t;
var n : place_count_t;
begin
  n := 0;
  for i : place_index_t do
    if i < place_count then
      if places[i].stage = s then n := n + 1; end;
    end;
  end;
  return n;
end;

function read_issuable() : boolean;
begin
  if read_count < READS & first_stage(WAIT_READ) < PLACES then
    return !guarded(first_stage(WAIT_READ) % PLACES);
  end;
  return false;
end;

function desc_issuable() : boolean;
begin
  return write_count < WRITES & desc_pending & !desc_writing
         & (!DESCRIPTOR_WAITS | place_count = 0);
end;

function write_issuable() : boolean;
begin
  if desc_issuable() then return true; end;
  if write_count < WRITES & first_unwritten() < PLACES then
    return places[first_unwritten() % PLACES].stage = FORMED;
  end;
  return false;
end;

function angle_has_places(a : angle_t) : boolean;
begin
  return exists i : place_index_t do i < place_count & places[i].angle = a end;
end;

-- the next word is a sample whose gather block is still taken
function gather_blocked() : boolean;
begin
  if stream_word.kind = SAMPLE then
    return gather_busy[stream_word.line][stream_word.depth % GATHER];
  end;
  return false;
end;

function stream_ready() : boolean;
begin
  if stream_word.kind = SAMPLE | stream_word.kind = LINE_END then
    return place_count < PLACES & !gather_blocked();
  end;
  return true;
end;

function drained() : boolean;
begin
  return source_events = ANGLES & !source_running & !stream_valid
         & place_count = 0 & read_count = 0 & write_count = 0
         & !desc_pending & out_released = ANGLES;
end;

procedure reset_all();
begin
  source_events := 0;
  source_running := false;
  undefine source_depth;
  undefine source_line;
  for l : line_t do source_lines[l] := false; end;
  source_end_pending := false;
  source_end_flag := false;
  stream_valid := false;
  undefine stream_word;

  out_in_event := false;
  undefine out_angle;
  for l : line_t do
    undefine out_next_depth[l];
    out_running[l] := false;
    for g : gather_t do gather_busy[l][g] := false; end;
  end;
  for a : angle_t do
    out_ended[a] := false;
    for l : line_t do out_read_error[a][l] := false; end;
  end;
  out_released := 0;
  undefine places;
  place_count := 0;
  desc_pending := false;
  desc_writing := false;
  desc_written := false;
  frame_write_error := false;

  undefine reads;
  read_count := 0;
  undefine writes;
  write_count := 0;
  for l : line_t do
    for k : part_t do memory[l][k] := junk_content(); end;
  end;
  errors_left := ERRORS;

  for l : line_t do
    expect_header[l] := no_angles();
    for k : block_t do expect_blocks[l][k] := no_angles(); end;
  end;
end;

startstate "reset"
begin
  reset_all();
end;

procedure check_frame();
var h : content_t;
var b : content_t;
begin
  if !frame_write_error then
    for l : line_t do
      h := memory[l][0];
      if !h.flag then
        assert !h.junk & h.angles = expect_header[l] "header misses an angle";
        for k : block_t do
          if expect_blocks[l][k] != no_angles() then
            b := memory[l][k + 1];
            assert !b.junk & b.angles = expect_blocks[l][k] "block misses an angle";
          end;
        end;
      end;
    end;
  end;
end;

procedure commit(j : write_index_t);
begin
  writes[j].committed := true;
  if !writes[j].desc then
    if writes[j].failed then
      memory[writes[j].addr.line][writes[j].addr.part] := junk_content();
    else
      memory[writes[j].addr.line][writes[j].addr.part] := writes[j].data;
    end;
  end;
end;

---------------------------------------------------------------- source

procedure source_advance();
var found : boolean;
begin
  found := false;
  for l : line_t do
    if !found & l > source_line & source_lines[l] then
      source_line := l;
      found := true;
    end;
  end;
  if !found & exists l : line_t do source_lines[l] end then
    source_depth := source_depth + 1;
    for l : line_t do
      if !found & source_lines[l] then
        source_line := l;
        found := true;
      end;
    end;
  end;
end;

procedure source_word(kind : word_kind_t; depth : depth_t; flag : boolean);
begin
  stream_word.kind := kind;
  stream_word.angle := source_events - 1;
  stream_word.line := source_line;
  stream_word.depth := depth;
  stream_word.flag := flag;
  stream_valid := true;
end;

-- choice 0 to 2 as in the message model, 3 presents no word this cycle
procedure source_step(choice : 0..3; flag : boolean);
begin
  if choice != 3 then
    if !source_running then
      source_events := source_events + 1;
      source_running := true;
      source_depth := 0;
      source_line := 0;
      for l : line_t do source_lines[l] := true; end;
      source_word(EVENT_START, 0, false);
      stream_word.line := 0;
    elsif source_end_pending then
      source_word(LINE_END, source_depth + 1, source_end_flag);
      source_end_pending := false;
      source_end_flag := false;
      source_lines[source_line] := false;
      source_advance();
    elsif !exists l : line_t do source_lines[l] end then
      source_word(EVENT_END, 0, false);
      stream_word.line := 0;
      source_running := false;
      undefine source_depth;
      undefine source_line;
    elsif choice = 2 then
      source_word(LINE_END, source_depth, flag);
      source_lines[source_line] := false;
      source_advance();
    else
      source_word(SAMPLE, source_depth, false);
      if choice = 1 then
        source_end_pending := true;
        source_end_flag := flag;
      else
        source_advance();
      end;
    end;
  end;
end;

function source_choice_ok(choice : 0..3; flag : boolean) : boolean;
begin
  if choice = 3 then return !flag; end;
  if !source_running then
    return source_events < ANGLES & choice = 0 & !flag;
  end;
  if source_end_pending | !exists l : line_t do source_lines[l] end then
    return choice = 0 & !flag;
  end;
  return (choice = 2 | source_depth < BLOCKS)
         & (choice = 0 -> !flag)
         & (choice = 1 & source_depth + 1 < BLOCKS -> flag)
         & (choice = 2 & source_depth < BLOCKS -> flag);
end;

---------------------------------------------------------------- one cycle

-- inputs of the cycle: the next stream word, arready, awready (address and
-- data together), a read response, a write response and an error on either
-- response; a read samples the memory at its address handshake and a write
-- commits at its response, the order that exposes a read passing a write
ruleset choice : 0..3; flag : boolean; ar_ready : boolean; aw_ready : boolean;
        r_valid : boolean; b_valid : boolean; fail : boolean do
  rule "cycle"
    (r_valid -> read_count > 0)
    & (b_valid -> write_count > 0)
    & (ar_ready -> read_issuable())
    & (aw_ready -> write_issuable())
    & source_choice_ok(choice, flag)
    & (fail -> errors_left > 0 & (r_valid != b_valid))
    & (stream_valid & !stream_ready() -> choice = 3 & !flag)
  ==>
  var take : boolean;
  var w : word_t;
  var read_place : place_count_t;
  var write_place : place_count_t;
  var return_place : place_count_t;
  var issue_desc : boolean;
  var p : place_t;
  var n : place_index_t;
  var old : content_t;
  var removed : boolean;
  var free_line : line_t;
  var free_gather : boolean;
  var free_block : block_t;
  begin
    -- decisions on the state at the start of the cycle
    take := stream_valid & stream_ready();
    if take then w := stream_word; end;

    read_place := PLACES;
    if ar_ready & read_issuable() then read_place := first_stage(WAIT_READ); end;

    issue_desc := aw_ready & desc_issuable();
    write_place := PLACES;
    if aw_ready & write_count < WRITES & !issue_desc & first_unwritten() < PLACES then
      n := first_unwritten() % PLACES;
      if places[n].stage = FORMED then write_place := n; end;
    end;

    return_place := PLACES;
    if r_valid then return_place := first_stage(READING); end;

    -- write response
    removed := false;
    free_gather := false;
    if b_valid then
      if !writes[0].committed then commit(0); end;
      if writes[0].desc then
        assert desc_writing "descriptor response with none expected";
        desc_writing := false;
        desc_pending := false;
        desc_written := true;
      else
        assert place_count > 0 & places[0].stage = WRITING "write response with none expected";
        assert places[0].addr = writes[0].addr "write response for another block";
        if fail then
          cover "write error" true;
          errors_left := errors_left - 1;
          frame_write_error := true;
        end;
        if GATHER_UNTIL_RESPONSE & !places[0].header then
          free_gather := true;
          free_line := places[0].addr.line;
          free_block := places[0].addr.part - 1;
        end;
        removed := true;
      end;
      for j : write_index_t do
        if j < write_count - 1 then writes[j] := writes[j + 1]; end;
      end;
      write_count := write_count - 1;
      undefine writes[write_count];
    end;

    -- read response
    if r_valid then
      assert return_place < PLACES "read response with no read expected";
      assert places[return_place].addr = reads[0].addr "read response for another block";
      old := reads[0].data;
      p := places[return_place];
      if fail then
        cover "read error on a header" p.header;
        cover "read error on a block" !p.header;
        errors_left := errors_left - 1;
        if !p.header then out_read_error[p.angle][p.addr.line] := true; end;
      end;
      if p.header then p.flag := p.flag | out_read_error[p.angle][p.addr.line]; end;
      places[return_place].data := merge(old, p, fail);
      places[return_place].stage := FORMED;
      for j : read_index_t do
        if j < read_count - 1 then reads[j] := reads[j + 1]; end;
      end;
      read_count := read_count - 1;
      undefine reads[read_count];
    end;

    -- write issue
    if issue_desc then
      check_frame();
      desc_writing := true;
      writes[write_count].desc := true;
      undefine writes[write_count].addr;
      undefine writes[write_count].data;
      writes[write_count].committed := false;
      writes[write_count].failed := false;
      write_count := write_count + 1;
    elsif write_place < PLACES then
      n := write_place;
      if places[n].header then
        for i : place_index_t do
          if i < n then
            if !places[i].header & places[i].angle = places[n].angle
               & places[i].addr.line = places[n].addr.line then
              assert places[i].stage = WRITING "header before its data";
            end;
          end;
        end;
      end;
      places[n].stage := WRITING;
      writes[write_count].desc := false;
      writes[write_count].addr := places[n].addr;
      writes[write_count].data := places[n].data;
      writes[write_count].committed := false;
      writes[write_count].failed := false;
      write_count := write_count + 1;
    end;

    -- read issue
    if read_place < PLACES then
      n := read_place;
      for i : place_index_t do
        if i < place_count & i != n then
          if places[i].addr = places[n].addr then
            assert places[i].stage != READING & places[i].stage != FORMED
              "two operations in flight on one block";
          end;
        end;
      end;
      for j : write_index_t do
        if j < write_count then
          if !writes[j].desc then
            assert writes[j].addr != places[n].addr "read passes a write in flight";
          end;
        end;
      end;
      places[n].stage := READING;
      reads[read_count].addr := places[n].addr;
      reads[read_count].data := memory[places[n].addr.line][places[n].addr.part];
      read_count := read_count + 1;
    end;

    -- stream word
    if take then
      stream_valid := false;
      undefine stream_word;
      switch w.kind
      case EVENT_START:
        assert !out_in_event "event start inside an event";
        out_in_event := true;
        out_angle := w.angle;
        for l : line_t do
          out_running[l] := true;
          out_next_depth[l] := 0;
        end;
      case SAMPLE:
        assert out_in_event & w.angle = out_angle "sample outside its event";
        assert out_running[w.line] & w.depth = out_next_depth[w.line] & w.depth < BLOCKS
          "sample out of order";
        out_next_depth[w.line] := w.depth + 1;
        p.header := false;
        p.addr.line := w.line;
        p.addr.part := w.depth + 1;
        p.angle := w.angle;
        p.flag := false;
        gather_busy[w.line][w.depth % GATHER] := GATHER_UNTIL_RESPONSE;
        expect_blocks[w.line][w.depth][w.angle] := true;
      case LINE_END:
        assert out_in_event & w.angle = out_angle & out_running[w.line] "line end out of order";
        assert w.depth = out_next_depth[w.line] "line end with a wrong length";
        out_running[w.line] := false;
        p.header := true;
        p.addr.line := w.line;
        p.addr.part := 0;
        p.angle := w.angle;
        p.flag := w.flag;
        expect_header[w.line][w.angle] := true;
      case EVENT_END:
        assert out_in_event & forall l : line_t do !out_running[l] end "event end with a line running";
        out_in_event := false;
        out_ended[w.angle] := true;
        if w.angle = ANGLES - 1 then desc_pending := true; end;
      end;
      if w.kind = SAMPLE | w.kind = LINE_END then
        if p.angle = 0 then
          p.stage := FORMED;
          p.data := direct(p);
        else
          p.stage := WAIT_READ;
          undefine p.data;
        end;
        p.wait := RTL_GUARD
                  & exists i : place_index_t do i < place_count & places[i].addr = p.addr end;
        p.wait_count := 0;
        if OLDEST_MATCH then
          for i : place_index_t do
            if i < place_count then
              if places[i].addr = p.addr then p.wait_count := p.wait_count + 1; end;
            end;
          end;
        end;
        assert place_count < PLACES "place overflow";
        places[place_count] := p;
        place_count := place_count + 1;
      end;
    end;

    -- retire the head place of the write response
    if removed then
      for i : place_index_t do
        if i < place_count - 1 then places[i] := places[i + 1]; end;
      end;
      place_count := place_count - 1;
      undefine places[place_count];
    end;
    if free_gather then
      gather_busy[free_line][free_block % GATHER] := false;
    end;

    -- context release in event order
    if out_released < ANGLES then
      if out_ended[out_released] & !angle_has_places(out_released) then
        out_released := out_released + 1;
      end;
    end;

    -- next stream word
    if !stream_valid then source_step(choice, flag); end;
  end;
end;

rule "start again"
  drained()
==>
begin
  reset_all();
end;

-- No liveness property here, because rumur's liveness pass over this model
-- takes several minutes. A state in which nothing can move again is found by
-- the deadlock check instead: only a finite number of cycles of a run can
-- change the state without moving a word, request or response, so such a
-- state always leads to one whose every cycle leaves it unchanged.

invariant "reads match the place table"
  read_count = count_stage(READING);

invariant "writes match the place table"
  write_count = count_stage(WRITING) + (desc_writing ? 1 : 0);

cover "every place taken" place_count = PLACES;
cover "every read outstanding" read_count = READS;
cover "every write outstanding" write_count = WRITES;
cover "stream held by a gather block"
  !GATHER_UNTIL_RESPONSE | (stream_valid & gather_blocked());
cover "a place with two earlier places on its block"
  ANGLES < 3
  | exists n : place_index_t do exists i : place_index_t do exists j : place_index_t do
      i < j & j < n & n < place_count
      & places[i].addr = places[n].addr & places[j].addr = places[n].addr
    end end end;
cover "read held by the guard"
  read_count < READS & first_stage(WAIT_READ) < PLACES
  & guarded(first_stage(WAIT_READ) % PLACES);
