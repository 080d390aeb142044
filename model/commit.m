-- Calibration commit protocol: loader, view sequencer, headers and in-flight pixels.

const
  PIXEL_SLOTS: 2;      -- pixels in flight at once
  VIEW_PIXELS: 2;      -- PIXELS_PER_VIEW
  GROUP_COUNT: 2;
  LIST_LIMIT: 3;       -- START requests in one run
  TWO_BEAT: false;     -- header and flux beat (BINS below 4)

type
  epoch_t: 0..1;
  copy_t: 0..1;
  group_t: 0..GROUP_COUNT-1;
  content_t: 0..LIST_LIMIT;   -- list that wrote a copy, 0 for never written or damaged
  degree_t: 1..2;
  slot_t: scalarset(PIXEL_SLOTS);
  count_t: 0..VIEW_PIXELS;
  mask_t: array [group_t] of boolean;

  stage_t: enum { STAGE_AIR, STAGE_MAP, STAGE_COEF };
  view_t: enum { VIEW_NONE, VIEW_FLUX, VIEW_OPEN, VIEW_PAD, VIEW_DONE };
  loader_t: enum { LOAD_IDLE, LOAD_RUN, LOAD_VERIFY, LOAD_HOLD, LOAD_WRITE };

  -- epoch record, with the contents it was committed over as ghost fields
  record_t: record
    select_air: copy_t;
    select_map: copy_t;
    mask: mask_t;
    degree: degree_t;
    expect_air: content_t;
    expect_map: content_t;
    expect_group: array [group_t] of content_t;
  end;

  pixel_t: record
    valid: boolean;
    epoch: epoch_t;
    stage: stage_t;
    group: group_t;
  end;

var
  -- TABLE MEMORIES
  air_content: array [copy_t] of content_t;   -- stands for RATE, AIR and BAD
  map_content: array [copy_t] of content_t;
  map_groups: array [copy_t] of mask_t;
  group_content: array [group_t] of content_t;
  group_valid: array [group_t] of boolean;
  group_degree: array [group_t] of degree_t;

  -- VIEW SEQUENCER
  records: array [epoch_t] of record_t;
  active: epoch_t;
  calibrated: boolean;

  -- LOADER
  loader: loader_t;
  start_held: boolean;
  lists: 0..LIST_LIMIT;
  list_id: content_t;
  load_air: boolean;
  load_map: boolean;
  load_mask: mask_t;
  load_group: array [group_t] of boolean;
  load_degree: degree_t;
  todo_air: boolean;
  todo_map: boolean;
  todo_group: array [group_t] of boolean;
  writing_group: array [group_t] of boolean;
  hold: boolean;

  -- PENDING COMMIT
  pending: boolean;
  pending_air: boolean;
  pending_map: boolean;
  pending_mask: mask_t;
  pending_degree: degree_t;
  pending_expect_air: content_t;   -- contents that the checked list left
  pending_expect_map: content_t;
  pending_expect_group: array [group_t] of content_t;

  -- INGRESS
  view: view_t;
  emitted: count_t;
  view_epoch: epoch_t;
  header_waiting: boolean;   -- a header beat is on the link with TVALID high

  -- PIPELINE
  pixels: array [slot_t] of pixel_t;

-- HELPERS
function view_active(): boolean;
begin
  return view = VIEW_FLUX | view = VIEW_OPEN | view = VIEW_PAD;
end;

function in_flight(e: epoch_t): boolean;
begin
  for i: slot_t do
    if pixels[i].valid then
      if pixels[i].epoch = e then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function any_in_flight(): boolean;
begin
  return in_flight(0) | in_flight(1);
end;

-- future views of the active epoch, unless headers are held until the next commit
function future_views(e: epoch_t): boolean;
begin
  return calibrated & !hold & e = active;
end;

function view_of(e: epoch_t): boolean;
begin
  return view_active() & view_epoch = e;
end;

function air_copy_live(c: copy_t): boolean;
begin
  for e: epoch_t do
    if records[e].select_air = c then
      if future_views(e) | view_of(e) then
        return true;
      endif;
      for i: slot_t do
        if pixels[i].valid then
          if pixels[i].epoch = e & pixels[i].stage = STAGE_AIR then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function map_copy_live(c: copy_t): boolean;
begin
  for e: epoch_t do
    if records[e].select_map = c then
      if future_views(e) | view_of(e) then
        return true;
      endif;
      for i: slot_t do
        if pixels[i].valid then
          if pixels[i].epoch = e
             & (pixels[i].stage = STAGE_AIR | pixels[i].stage = STAGE_MAP) then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function group_live(g: group_t): boolean;
begin
  for e: epoch_t do
    if records[e].mask[g] & (future_views(e) | view_of(e)) then
      return true;
    endif;
  endfor;
  for i: slot_t do
    if pixels[i].valid then
      if (pixels[i].stage = STAGE_AIR | pixels[i].stage = STAGE_MAP) then
        if records[pixels[i].epoch].mask[g] then
          return true;
        endif;
      elsif pixels[i].stage = STAGE_COEF then
        if pixels[i].group = g then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

-- every group of the map that the new set will use is valid at the captured degree
function new_mask_valid(verify: boolean): boolean;
begin
  for g: group_t do
    if (load_map & load_mask[g]) | (!load_map & records[active].mask[g]) then
      if !((group_valid[g] & group_degree[g] = load_degree) | (verify & load_group[g])) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function list_written(): boolean;
begin
  return !todo_air & !todo_map & !todo_group[0] & !todo_group[1]
         & !writing_group[0] & !writing_group[1];
end;

procedure clear_list();
begin
  undefine list_id;
  undefine load_air;
  undefine load_map;
  undefine load_mask;
  undefine load_group;
  undefine load_degree;
  undefine todo_air;
  undefine todo_map;
  undefine todo_group;
  for g: group_t do
    writing_group[g] := false;
  endfor;
  loader := LOAD_IDLE;
end;

procedure abort_list();
begin
  if loader = LOAD_WRITE then
    calibrated := false;   -- LOST
  endif;
  hold := false;
  clear_list();
end;

-- the checked list becomes the pending commit
procedure make_pending();
begin
  pending := true;
  pending_air := load_air;
  pending_map := load_map;
  pending_degree := load_degree;
  if load_map then
    pending_mask := load_mask;
  else
    pending_mask := records[active].mask;
  endif;
  if load_air then
    pending_expect_air := air_content[1 - records[active].select_air];
  else
    pending_expect_air := air_content[records[active].select_air];
  endif;
  if load_map then
    pending_expect_map := map_content[1 - records[active].select_map];
  else
    pending_expect_map := map_content[records[active].select_map];
  endif;
  for g: group_t do
    if pending_mask[g] then
      pending_expect_group[g] := group_content[g];
    else
      undefine pending_expect_group[g];
    endif;
  endfor;
  clear_list();
end;

procedure clear_pending();
begin
  pending := false;
  undefine pending_air;
  undefine pending_map;
  undefine pending_mask;
  undefine pending_degree;
  undefine pending_expect_air;
  undefine pending_expect_map;
  undefine pending_expect_group;
end;

procedure commit();
var next: epoch_t;
begin
  next := 1 - active;
  assert !in_flight(next) & !view_of(next) "record of a live epoch overwritten";

  -- derived from the active record
  records[next].select_air := records[active].select_air;
  records[next].select_map := records[active].select_map;
  records[next].mask := records[active].mask;
  if pending_air then
    records[next].select_air := 1 - records[active].select_air;
  endif;
  if pending_map then
    records[next].select_map := 1 - records[active].select_map;
    records[next].mask := pending_mask;
  endif;
  records[next].degree := pending_degree;

  records[next].expect_air := air_content[records[next].select_air];
  records[next].expect_map := map_content[records[next].select_map];
  assert records[next].expect_air != 0 & records[next].expect_map != 0
    "commit over an unloaded table copy";
  for g: group_t do
    assert records[next].mask[g] = map_groups[records[next].select_map][g]
      "group mask differs from the selected map";
    if records[next].mask[g] then
      records[next].expect_group[g] := group_content[g];
      assert group_valid[g] & group_degree[g] = pending_degree & group_content[g] != 0
        "commit over an invalid group";
    else
      undefine records[next].expect_group[g];
    endif;
  endfor;
  assert records[next].expect_air = pending_expect_air
    & records[next].expect_map = pending_expect_map
    "pending set changed before its commit";
  for g: group_t do
    if records[next].mask[g] then
      assert pending_mask[g] & group_content[g] = pending_expect_group[g]
        "pending set changed before its commit";
    endif;
  endfor;

  active := next;
  calibrated := true;
  clear_pending();
end;

procedure emit(i: slot_t);
begin
  pixels[i].valid := true;
  pixels[i].epoch := view_epoch;
  pixels[i].stage := STAGE_AIR;
  undefine pixels[i].group;
  emitted := emitted + 1;
end;

procedure close_view();
begin
  view := VIEW_NONE;
  emitted := 0;
  undefine view_epoch;
end;

startstate
begin
  for c: copy_t do
    air_content[c] := 0;
    map_content[c] := 0;
    for g: group_t do
      map_groups[c][g] := false;
    endfor;
  endfor;
  for g: group_t do
    group_content[g] := 0;
    group_valid[g] := false;
    group_degree[g] := 1;
  endfor;
  for e: epoch_t do
    records[e].select_air := 0;
    records[e].select_map := 0;
    for g: group_t do
      records[e].mask[g] := false;
      undefine records[e].expect_group[g];
    endfor;
    records[e].degree := 1;
    records[e].expect_air := 0;
    records[e].expect_map := 0;
  endfor;
  active := 0;
  calibrated := false;
  start_held := false;
  lists := 0;
  hold := false;
  clear_list();
  clear_pending();
  view := VIEW_NONE;
  emitted := 0;
  undefine view_epoch;
  header_waiting := false;
  for i: slot_t do
    pixels[i].valid := false;
    undefine pixels[i].epoch;
    undefine pixels[i].stage;
    undefine pixels[i].group;
  endfor;
end;

-- SOFTWARE
rule "START written"
  lists < LIST_LIMIT & !start_held
==>
begin
  start_held := true;
end;

ruleset air: boolean; map: boolean; map_code: 1..2; group0: boolean; group1: boolean;
        degree: degree_t; quiesce: boolean do
  rule "list captured"
    start_held & loader = LOAD_IDLE & !pending & !in_flight(1 - active)
    & (map | map_code = 1)
  ==>
  begin
    start_held := false;
    lists := lists + 1;
    list_id := lists;
    load_air := air;
    load_map := map;
    load_mask[0] := map;
    load_mask[1] := map & map_code = 2;
    load_group[0] := group0;
    load_group[1] := group1;
    load_degree := degree;
    todo_air := air;
    todo_map := map;
    todo_group[0] := group0;
    todo_group[1] := group1;
    if quiesce then
      loader := LOAD_VERIFY;
    else
      loader := LOAD_RUN;
    endif;
  endrule;
endruleset;

-- LOADER
-- Descriptors are taken in the order AIR, MAP, group 0, group 1.
rule "air table written"
  (loader = LOAD_RUN | loader = LOAD_WRITE) & todo_air
==>
var c: copy_t;
begin
  c := 1 - records[active].select_air;
  assert !air_copy_live(c) "write to a live air copy";
  air_content[c] := list_id;
  todo_air := false;
end;

rule "map table written"
  (loader = LOAD_RUN | loader = LOAD_WRITE) & !todo_air & todo_map
==>
var c: copy_t;
begin
  c := 1 - records[active].select_map;
  assert !map_copy_live(c) "write to a live map copy";
  map_content[c] := list_id;
  map_groups[c] := load_mask;
  todo_map := false;
end;

ruleset g: group_t do
  rule "group descriptor started"
    (loader = LOAD_RUN | loader = LOAD_WRITE) & !todo_air & !todo_map
    & todo_group[g] & !writing_group[0] & !writing_group[1] & (g = 0 | !todo_group[0])
  ==>
  begin
    if loader = LOAD_RUN & records[active].mask[g] then
      abort_list();   -- LIVE
    else
      assert !group_live(g) "write to a live coefficient group";
      group_valid[g] := false;
      group_content[g] := 0;
      writing_group[g] := true;
    endif;
  endrule;

  rule "group descriptor ended"
    (loader = LOAD_RUN | loader = LOAD_WRITE) & writing_group[g]
  ==>
  begin
    assert !group_live(g) "write to a live coefficient group";
    group_valid[g] := true;
    group_degree[g] := load_degree;
    group_content[g] := list_id;
    writing_group[g] := false;
    todo_group[g] := false;
  endrule;
endruleset;

rule "list aborted on a data error"
  loader = LOAD_RUN | loader = LOAD_VERIFY | loader = LOAD_WRITE
==>
begin
  abort_list();
end;

rule "list ended"
  loader = LOAD_RUN & list_written()
==>
begin
  if !calibrated & !(load_air & load_map) then
    abort_list();   -- INCOMPLETE
  elsif !new_mask_valid(false) then
    abort_list();   -- INVALID
  else
    make_pending();
  endif;
end;

rule "verify pass ended"
  loader = LOAD_VERIFY
==>
begin
  if !calibrated & !(load_air & load_map) then
    abort_list();
  elsif !new_mask_valid(true) then
    abort_list();
  else
    loader := LOAD_HOLD;
    hold := true;
  endif;
end;

rule "write pass started"
  loader = LOAD_HOLD & !view_active() & !any_in_flight()
==>
begin
  loader := LOAD_WRITE;
end;

rule "write pass ended"
  loader = LOAD_WRITE & list_written()
==>
begin
  if !new_mask_valid(false) then
    abort_list();   -- LOST
  else
    hold := false;
    make_pending();
    commit();
  endif;
end;

rule "commit at once"
  pending & !view_active()
==>
begin
  commit();
end;

-- LINK
rule "header beat presented"
  !header_waiting
==>
begin
  header_waiting := true;
end;

rule "header accepted"
  header_waiting & calibrated & !hold & (view = VIEW_NONE | view = VIEW_DONE)
==>
begin
  if pending then
    commit();
  endif;
  header_waiting := false;
  view_epoch := active;
  emitted := 0;
  if TWO_BEAT then
    view := VIEW_FLUX;
  else
    view := VIEW_OPEN;
  endif;
end;

-- A waiting header pads a short view even while headers are held.
rule "short view padded before a waiting header"
  header_waiting & calibrated & (view = VIEW_OPEN | view = VIEW_FLUX)
==>
begin
  view := VIEW_PAD;
end;

rule "idle timeout"
  !header_waiting & (view = VIEW_FLUX | view = VIEW_OPEN | view = VIEW_DONE)
==>
begin
  if view = VIEW_DONE then
    close_view();
  else
    view := VIEW_PAD;
  endif;
end;

rule "flux beat accepted"
  view = VIEW_FLUX & !header_waiting & calibrated
==>
begin
  view := VIEW_OPEN;
end;

ruleset i: slot_t do
  rule "pixel beat accepted"
    view = VIEW_OPEN & !header_waiting & calibrated & !pixels[i].valid
  ==>
  begin
    emit(i);
    if emitted = VIEW_PIXELS then
      view := VIEW_DONE;
    endif;
  endrule;

  rule "pad pixel emitted"
    view = VIEW_PAD & !pixels[i].valid
  ==>
  begin
    emit(i);
    if emitted = VIEW_PIXELS then
      close_view();
    endif;
  endrule;
endruleset;

-- PIPELINE
-- Stages may stall for any time and pixels may pass each other in the lanes.
ruleset i: slot_t do
  rule "air read"
    pixels[i].valid & pixels[i].stage = STAGE_AIR
  ==>
  var e: epoch_t;
  begin
    e := pixels[i].epoch;
    assert air_content[records[e].select_air] = records[e].expect_air
      "air copy changed under a pixel";
    pixels[i].stage := STAGE_MAP;
  endrule;

  ruleset g: group_t do
    rule "map read"
      pixels[i].valid & pixels[i].stage = STAGE_MAP
    ==>
    var e: epoch_t;
    begin
      e := pixels[i].epoch;
        assert map_content[records[e].select_map] = records[e].expect_map
        "map copy changed under a pixel";
      if map_groups[records[e].select_map][g] then
        pixels[i].group := g;
        pixels[i].stage := STAGE_COEF;
      endif;
    endrule;
  endruleset;

  rule "coefficient read and output beat"
    pixels[i].valid & pixels[i].stage = STAGE_COEF
  ==>
  var e: epoch_t;
  var g: group_t;
  begin
    e := pixels[i].epoch;
    g := pixels[i].group;
    assert records[e].mask[g] "pixel group outside its epoch mask";
    assert group_valid[g] & group_degree[g] = records[e].degree
      & group_content[g] = records[e].expect_group[g]
      "coefficient group changed under a pixel";
    pixels[i].valid := false;
    undefine pixels[i].epoch;
    undefine pixels[i].stage;
    undefine pixels[i].group;
  endrule;
endruleset;

-- PROPERTIES
invariant "active mask matches its map"
  calibrated ->
    forall g: group_t do
      records[active].mask[g] = map_groups[records[active].select_map][g]
    endforall;

invariant "active view belongs to the active epoch"
  view_active() -> view_epoch = active;

liveness "list ends" loader = LOAD_IDLE;

liveness "commit happens" !pending;

liveness "held START captured" !start_held;

liveness "pipeline drains" !any_in_flight();
