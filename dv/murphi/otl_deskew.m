-- Deskew of the OTL4.4 receiver at a small size: lanes write tagged blocks into
-- per-lane rows, one reader takes them back in frame order.

const
  LANES: 3;  -- logical lanes
  DEPTH: 4;  -- blocks held per lane
  ROWS: 2;  -- block rows per frame
  FRAMES: 4;  -- LLM values, so block indices run modulo ROWS * FRAMES
  SKEW: 3;  -- largest lead of one lane over another, in blocks
  MARGIN: 1;  -- rows kept free for the hold register and the read pipeline
  CAPACITY: DEPTH - MARGIN;
  INDICES: ROWS * FRAMES;

type
  lane_t: 0..LANES - 1;
  index_t: 0..INDICES - 1;
  slot_t: 0..DEPTH - 1;
  turn_t: 0..LANES - 1;
  phase_t: enum { HUNT, FILL, ALIGNED };

  row_t: record
    written: boolean;
    tag: index_t;
  end;

var
  next_write: array [lane_t] of index_t;  -- next block each lane writes
  next_read: array [lane_t] of index_t;  -- next block of each lane the reader takes
  store: array [lane_t] of array [slot_t] of row_t;
  phase: phase_t;
  start: index_t;  -- common start block of FILL
  started: array [lane_t] of boolean;  -- lane has reached the start block
  read_block: index_t;
  read_turn: turn_t;
  losses: 0..1;  -- alignment losses since the first alignment

-- Distance from a to b going forward, modulo the index range
function ahead(a: index_t; b: index_t): index_t;
begin
  return (b + INDICES - a) % INDICES;
end;

function slowest(): index_t;
var low: index_t;
begin
  low := next_write[0];
  for l: lane_t do
    if ahead(next_write[l], low) < INDICES / 2 & next_write[l] != low then
      low := next_write[l];
    endif;
  endfor;
  return low;
end;

-- Lane of block row position turn in the frame of block index b
function reader_lane(b: index_t; turn: turn_t): lane_t;
begin
  return (turn + b / ROWS) % LANES;
end;

procedure discard();
begin
  for l: lane_t do
    for s: slot_t do
      store[l][s].written := false;
      undefine store[l][s].tag;
    endfor;
    started[l] := false;
    undefine next_read[l];
  endfor;
  undefine read_block;
  undefine read_turn;
  undefine start;
  phase := HUNT;
end;

startstate
begin
  for l: lane_t do
    next_write[l] := 0;
  endfor;
  discard();
  losses := 0;
end;

-- ONE CYCLE
-- In every cycle each lane in the mask writes its next block, unless that would
-- put it more than SKEW blocks ahead of the slowest lane (the far end and the
-- gearboxes decide the rest). The reader then takes up to one block of every
-- lane, only blocks written in an earlier cycle, in frame order.
procedure write_block(l: lane_t);
var slot: slot_t;
begin
  slot := next_write[l] % DEPTH;
  if phase = FILL & !started[l] & next_write[l] = start then
    started[l] := true;
    next_read[l] := start;
  endif;
  if phase != HUNT & started[l] then
    -- a row still holding a block the reader needs would be overwritten
    if store[l][slot].written & ahead(next_read[l], store[l][slot].tag) < DEPTH then
      if phase = ALIGNED then
        losses := 1;
      endif;
      discard();
    else
      store[l][slot].written := true;
      store[l][slot].tag := next_write[l];
    endif;
  endif;
  next_write[l] := (next_write[l] + 1) % INDICES;
end;

function readable(written: array [lane_t] of index_t): boolean;
var l: lane_t;
begin
  l := reader_lane(read_block, read_turn);
  return ahead(read_block, written[l]) > 0 & ahead(read_block, written[l]) < INDICES / 2;
end;

procedure read_block_of_turn();
var l: lane_t;
begin
  l := reader_lane(read_block, read_turn);
  assert store[l][read_block % DEPTH].written "read before write";
  assert store[l][read_block % DEPTH].tag = read_block "read after overwrite";
  assert next_read[l] = read_block "reader out of order";
  next_read[l] := (read_block + 1) % INDICES;
  if read_turn = LANES - 1 then
    read_turn := 0;
    read_block := (read_block + 1) % INDICES;
  else
    read_turn := read_turn + 1;
  endif;
end;

ruleset mask: 0..(1 << LANES) - 1 do
  rule "cycle"
    forall l: lane_t do
      ((mask >> l) & 1) = 0 | ahead(slowest(), next_write[l]) < SKEW
    endforall
  ==>
  var before: array [lane_t] of index_t;
  var reads: 0..LANES;
  begin
    before := next_write;
    for l: lane_t do
      if ((mask >> l) & 1) = 1 then
        write_block(l);
      endif;
    endfor;
    reads := 0;
    while phase = ALIGNED & reads < LANES & readable(before) do
      read_block_of_turn();
      reads := reads + 1;
    endwhile;
  end;
endruleset;

-- START RULE
-- Out of alignment, the start block is the next frame boundary that no lane has
-- reached yet, so every lane writes it; the reader starts only once every lane
-- has written it and no lane is more than CAPACITY blocks past it.
rule "choose the start block"
  phase = HUNT
==>
var lead: index_t;
var candidate: index_t;
begin
  lead := slowest();
  for l: lane_t do
    if ahead(lead, next_write[l]) < INDICES / 2 then
      lead := next_write[l];
    endif;
  endfor;
  candidate := lead;
  while candidate % ROWS != 0 do
    candidate := (candidate + 1) % INDICES;
  endwhile;
  start := candidate;
  phase := FILL;
end;

rule "start the reader"
  phase = FILL
  & forall l: lane_t do started[l] & ahead(start, next_write[l]) > 0 endforall
==>
begin
  if exists l: lane_t do ahead(start, next_write[l]) > CAPACITY endexists then
    discard();
  else
    read_block := start;
    read_turn := 0;
    phase := ALIGNED;
  endif;
end;

-- PROPERTIES
-- Within the capacity an aligned block never loses alignment.
invariant "no loss within the capacity"
  SKEW > CAPACITY | losses = 0;

-- The reader never trails a lane by more than the rows it holds.
invariant "reader within the stored rows"
  phase != ALIGNED
  | forall l: lane_t do ahead(next_read[l], next_write[l]) <= DEPTH endforall;

cover "aligned" phase = ALIGNED;
cover "a whole frame read" phase = ALIGNED & read_block = (start + ROWS) % INDICES;
