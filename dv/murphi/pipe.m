-- Check pipeline: first and second phase, column scoreboard, layer buffer, layer tag

const
  LAYERS: 3;
  DEG: 2;
  COLS: 3;
  ITERS: 2;
  RLAT: 2;
  WLAT: 2;
  LBUF: 3;
  USE_TAG: true;

type
  layer_t: 0..LAYERS-1;
  pos_t: 0..DEG-1;
  col_t: 0..COLS-1;
  iter_t: 0..ITERS;
  version_t: 0..ITERS*LAYERS;
  count_t: 0..LBUF;

  slot_r: record
    valid: boolean;
    layer: layer_t;
    pos: pos_t;
    iter: iter_t;
  end;

var
  code: array [layer_t] of array [pos_t] of col_t;
  p1_iter: iter_t;
  p1_layer: layer_t;
  p1_pos: pos_t;
  rd: array [0..RLAT-1] of slot_r;
  lb: array [0..LBUF-1] of slot_r;
  lb_count: count_t;
  p2_open: boolean;
  wr: array [0..WLAT-1] of slot_r;
  pending: array [col_t] of boolean;
  version: array [col_t] of version_t;
  writes_done: array [0..ITERS-1] of 0..LAYERS*DEG;
  stopped: boolean;
  decided: 0..ITERS;

function col_degree(j: col_t): 0..LAYERS;
var n: 0..LAYERS;
begin
  n := 0;
  for l: layer_t do
    for p: pos_t do
      if code[l][p] = j then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function expected_version(t: iter_t; l: layer_t; j: col_t): version_t;
var n: version_t;
begin
  n := t * col_degree(j);
  for m: layer_t do
    if m < l then
      for p: pos_t do
        if code[m][p] = j then n := n + 1; endif;
      endfor;
    endif;
  endfor;
  return n;
end;

function in_flight(): 0..RLAT+LBUF;
var n: 0..RLAT+LBUF;
begin
  n := lb_count;
  for s: 0..RLAT-1 do
    if rd[s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

-- entries of the head layer present in the layer buffer
function head_layer_complete(): boolean;
var n: 0..LBUF;
begin
  if lb_count = 0 then return false; endif;
  n := 0;
  for s: 0..LBUF-1 do
    if s < lb_count & lb[s].layer = lb[0].layer & lb[s].iter = lb[0].iter then n := n + 1; endif;
  endfor;
  return n = DEG;
end;

procedure clear_slot(var s: slot_r);
begin
  s.valid := false;
  undefine s.layer;
  undefine s.pos;
  undefine s.iter;
end;

-- every code and column order of this size; a layer with a repeated column is skipped
ruleset c00: col_t; c01: col_t; c10: col_t; c11: col_t; c20: col_t; c21: col_t do
startstate "code choice"
begin
  code[0][0] := c00;
  code[0][1] := c01;
  code[1][0] := c10;
  code[1][1] := c11;
  code[2][0] := c20;
  code[2][1] := c21;
  p1_iter := 0;
  p1_layer := 0;
  p1_pos := 0;
  for s: 0..RLAT-1 do clear_slot(rd[s]); endfor;
  for s: 0..LBUF-1 do clear_slot(lb[s]); endfor;
  lb_count := 0;
  p2_open := false;
  for s: 0..WLAT-1 do clear_slot(wr[s]); endfor;
  for j: col_t do
    pending[j] := false;
    version[j] := 0;
  endfor;
  for t: 0..ITERS-1 do writes_done[t] := 0; endfor;
  stopped := c00 = c01 | c10 = c11 | c20 = c21;
  decided := 0;
end;
endruleset;

-- one clock: second phase, pipelines and first phase move together; a bubble stands
-- for a first-phase stall of another cause
ruleset bubble: boolean do
rule "clock"
  !stopped
==>
var
  issue: boolean;
  pop: boolean;
  j: col_t;
  t: iter_t;
  head: slot_r;
  out: slot_r;
begin
  -- write stage retires
  out := wr[WLAT-1];
  if out.valid then
    j := code[out.layer][out.pos];
    assert pending[j] "write to a column that is not pending";
    pending[j] := false;
    version[j] := version[j] + 1;
    writes_done[out.iter] := writes_done[out.iter] + 1;
  endif;
  for s: 1..WLAT-1 do wr[WLAT-s] := wr[WLAT-s-1]; endfor;
  clear_slot(wr[0]);

  -- second phase pops the head when its layer is complete, and the first layer of an
  -- iteration waits for the previous stop decision
  pop := false;
  if lb_count > 0 & (p2_open | head_layer_complete()) then
    head := lb[0];
    if head.layer != 0 | head.iter = 0 | decided >= head.iter then
      pop := true;
    endif;
  endif;
  if pop then
    t := USE_TAG ? head.iter : p1_iter;
    assert t = head.iter "tag: second phase used another iteration's weight";
    wr[0] := head;
    p2_open := head.pos < DEG - 1;
    for s: 0..LBUF-2 do lb[s] := lb[s+1]; endfor;
    clear_slot(lb[LBUF-1]);
    lb_count := lb_count - 1;
  endif;

  -- read pipeline delivers into the layer buffer
  if rd[RLAT-1].valid then
    assert lb_count < LBUF "layer buffer overflow";
    lb[lb_count] := rd[RLAT-1];
    lb_count := lb_count + 1;
  endif;
  for s: 1..RLAT-1 do rd[RLAT-s] := rd[RLAT-s-1]; endfor;
  clear_slot(rd[0]);

  -- first phase reads unless the column is pending or the buffer could overflow
  issue := !bubble & p1_iter < ITERS & in_flight() < LBUF;
  if issue then
    j := code[p1_layer][p1_pos];
    if pending[j] then issue := false; endif;
  endif;
  if issue then
    assert version[j] = expected_version(p1_iter, p1_layer, j) "stale column read";
    pending[j] := true;
    rd[0].valid := true;
    rd[0].layer := p1_layer;
    rd[0].pos := p1_pos;
    rd[0].iter := p1_iter;
    if p1_pos = DEG - 1 then
      p1_pos := 0;
      if p1_layer = LAYERS - 1 then
        p1_layer := 0;
        p1_iter := p1_iter + 1;
      else
        p1_layer := p1_layer + 1;
      endif;
    else
      p1_pos := p1_pos + 1;
    endif;
  endif;
end;
endruleset;

-- after the last write of iteration t the stop decision is known, and may be to stop
ruleset t: 0..ITERS-1 do
  rule "continue after iteration"
    !stopped & decided = t & writes_done[t] = LAYERS * DEG
  ==>
  begin
    decided := t + 1;
  end;

  rule "stop after iteration"
    !stopped & decided = t & writes_done[t] = LAYERS * DEG
  ==>
  begin
    -- discard the speculative work of the next iteration
    for s: 0..RLAT-1 do
      if rd[s].valid then
        assert rd[s].iter = t + 1 "discarding work of a finished iteration";
        pending[code[rd[s].layer][rd[s].pos]] := false;
        clear_slot(rd[s]);
      endif;
    endfor;
    for s: 0..LBUF-1 do
      if s < lb_count then
        assert lb[s].iter = t + 1 "discarding work of a finished iteration";
        pending[code[lb[s].layer][lb[s].pos]] := false;
      endif;
      clear_slot(lb[s]);
    endfor;
    for s: 0..WLAT-1 do
      assert !wr[s].valid "write of the next iteration before the stop decision";
    endfor;
    lb_count := 0;
    p2_open := false;
    stopped := true;
    for j: col_t do
      assert !pending[j] "pending bit left after stop";
      assert version[j] = (t + 1) * col_degree(j) "memory does not hold the stopped iteration";
    endfor;
  end;
endruleset;

rule "finished"
  stopped | decided = ITERS
==>
begin
end;

invariant "pending bits match reads in flight"
  forall j: col_t do
    pending[j] = (exists s: 0..RLAT-1 do rd[s].valid & code[rd[s].layer][rd[s].pos] = j endexists |
                  exists s: 0..LBUF-1 do s < lb_count & code[lb[s].layer][lb[s].pos] = j endexists |
                  exists s: 0..WLAT-1 do wr[s].valid & code[wr[s].layer][wr[s].pos] = j endexists)
  endforall;
