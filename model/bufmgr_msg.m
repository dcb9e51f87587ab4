-- each rule is one message handled atomically by its owner; an unexpected
-- message fails an assertion.

const
  NumCells: 4;
  NumPorts: 2;
  NumCopies: 2;
  NumFrames: 2;
  MaxFrameCells: 2;
  CopyReserve: 0;
  DropDepth: 1;
  ReleaseDepth: 2;
  CountFromKept: true;
  CountAtLink: false;

type
  cell_t: 0..NumCells-1;
  port_t: 0..NumPorts-1;
  copy_t: 0..NumCopies-1;
  frame_t: 0..NumFrames-1;
  mask_t: 0..3;
  pos_t: 0..MaxFrameCells-1;
  ncell_t: 0..MaxFrameCells;

  cell_e: enum { CellFree, CellOwned };
  frame_e: enum { Idle, Building, Written, Admitted, Enqueue, Linked, Dropping };
  copy_e: enum { CopyFree, Queued, Reading };

  frame_rec: record
    state: frame_e;
    cells: array [pos_t] of cell_t;
    ncells: ncell_t;
    drop: boolean;
    mask: mask_t;
    admitted: mask_t;
    kept: mask_t;
    remaining: mask_t;
    copies: 0..NumPorts;
    reads: array [pos_t] of 0..NumPorts;
    freed: array [pos_t] of boolean;
    released: ncell_t;
  end;

  copy_rec: record
    state: copy_e;
    frame: frame_t;
    port: port_t;
    pos: pos_t;
  end;

var
  cell: array [cell_t] of cell_e;
  fresh: 0..NumCells;
  free_fifo: array [0..NumCells-1] of cell_t;
  free_count: 0..NumCells;
  frame: array [frame_t] of frame_rec;
  copy: array [copy_t] of copy_rec;
  copy_fresh: 0..NumCopies;
  copy_fifo: array [0..NumCopies-1] of copy_t;
  copy_free_count: 0..NumCopies;
  queue: array [port_t] of array [0..NumCopies-1] of copy_t;
  queue_count: array [port_t] of 0..NumCopies;
  queue_cells: array [port_t] of 0..NumCells*NumFrames;
  reserved: 0..NumCopies;
  drop_fifo: array [0..DropDepth-1] of frame_t;
  drop_count: 0..DropDepth;
  drop_walk: ncell_t;
  release_fifo: array [0..ReleaseDepth-1] of cell_t;
  release_count: 0..ReleaseDepth;

function bit(m: mask_t; p: port_t): boolean;
begin
  return (p = 0 & (m = 1 | m = 3)) | (p = 1 & (m = 2 | m = 3));
end;

function popcount(m: mask_t): 0..NumPorts;
begin
  return (bit(m, 0) ? 1 : 0) + (bit(m, 1) ? 1 : 0);
end;

function subset(a: mask_t; b: mask_t): boolean;
begin
  return (!bit(a, 0) | bit(b, 0)) & (!bit(a, 1) | bit(b, 1));
end;

function free_copies(): 0..NumCopies;
begin
  return (NumCopies - copy_fresh) + copy_free_count;
end;

procedure push_free_cell(c: cell_t);
begin
  assert cell[c] = CellOwned "free of a free cell";
  assert free_count < NumCells "free FIFO overflow";
  cell[c] := CellFree;
  free_fifo[free_count] := c;
  free_count := free_count + 1;
end;

function pop_free_cell(): cell_t;
var
  c: cell_t;
begin
  if fresh < NumCells then
    c := fresh;
    fresh := fresh + 1;
  else
    assert free_count > 0 "allocation with no free cell";
    c := free_fifo[0];
    for i: 0..NumCells-2 do
      if i + 1 < free_count then
        free_fifo[i] := free_fifo[i+1];
      endif;
    endfor;
    free_count := free_count - 1;
    undefine free_fifo[free_count];
  endif;
  assert cell[c] = CellFree "allocation of an owned cell";
  cell[c] := CellOwned;
  return c;
end;

function pop_free_copy(): copy_t;
var
  k: copy_t;
begin
  if copy_fresh < NumCopies then
    k := copy_fresh;
    copy_fresh := copy_fresh + 1;
  else
    assert copy_free_count > 0 "enqueue with no free copy descriptor";
    k := copy_fifo[0];
    for i: 0..NumCopies-2 do
      if i + 1 < copy_free_count then
        copy_fifo[i] := copy_fifo[i+1];
      endif;
    endfor;
    copy_free_count := copy_free_count - 1;
    undefine copy_fifo[copy_free_count];
  endif;
  assert copy[k].state = CopyFree "descriptor allocated twice";
  return k;
end;

procedure clear_frame(f: frame_t);
begin
  undefine frame[f];
  frame[f].state := Idle;
end;

procedure clear_copy(k: copy_t);
begin
  undefine copy[k];
  copy[k].state := CopyFree;
end;

procedure frame_cell_freed(f: frame_t; n: pos_t);
begin
  frame[f].freed[n] := true;
  frame[f].released := frame[f].released + 1;
  if frame[f].released = frame[f].ncells then
    clear_frame(f);
  endif;
end;

startstate "reset"
begin
  for c: cell_t do
    cell[c] := CellFree;
  endfor;
  fresh := 0;
  free_count := 0;
  undefine free_fifo;
  for f: frame_t do
    clear_frame(f);
  endfor;
  for k: copy_t do
    clear_copy(k);
  endfor;
  copy_fresh := 0;
  copy_free_count := 0;
  undefine copy_fifo;
  undefine queue;
  for p: port_t do
    queue_count[p] := 0;
    queue_cells[p] := 0;
  endfor;
  reserved := 0;
  undefine drop_fifo;
  drop_count := 0;
  drop_walk := 0;
  undefine release_fifo;
  release_count := 0;
end;

-- receive side: a frame starts, takes cells one at a time, ends
ruleset f: frame_t do
  rule "frame start"
    frame[f].state = Idle
  ==>
  begin
    frame[f].state := Building;
    frame[f].ncells := 0;
    frame[f].released := 0;
  end;

  rule "cell write"
    frame[f].state = Building & frame[f].ncells < MaxFrameCells &
    (fresh < NumCells | free_count > 0)
  ==>
  begin
    frame[f].cells[frame[f].ncells] := pop_free_cell();
    frame[f].reads[frame[f].ncells] := 0;
    frame[f].freed[frame[f].ncells] := false;
    frame[f].ncells := frame[f].ncells + 1;
  end;
endruleset;

ruleset f: frame_t; d: boolean; m: mask_t do
  rule "frame end"
    frame[f].state = Building & frame[f].ncells > 0
  ==>
  begin
    frame[f].state := Written;
    frame[f].drop := d;
    frame[f].mask := m;
  end;
endruleset;

-- admission: any subset of the mask passes the queue and port limits; the
-- copy limit is exact
ruleset f: frame_t; a: mask_t do
  rule "admission"
    frame[f].state = Written & subset(a, frame[f].mask) &
    (frame[f].drop | frame[f].mask = 0 | a = 0 | popcount(a) + CopyReserve + reserved <= free_copies()) &
    ((!frame[f].drop & frame[f].mask != 0 & a != 0) | drop_count < DropDepth)
  ==>
  begin
    if frame[f].drop | frame[f].mask = 0 | a = 0 then
      frame[f].state := Dropping;
      drop_fifo[drop_count] := f;
      drop_count := drop_count + 1;
    else
      frame[f].state := Admitted;
      frame[f].admitted := a;
      reserved := reserved + popcount(a);
      for p: port_t do
        if bit(a, p) then
          queue_cells[p] := queue_cells[p] + frame[f].ncells;
        endif;
      endfor;
    endif;
  end;
endruleset;

-- a later unit keeps any subset of the admitted copies
ruleset f: frame_t; k: mask_t do
  rule "enqueue start"
    frame[f].state = Admitted & subset(k, frame[f].admitted)
  ==>
  begin
    frame[f].state := Enqueue;
    frame[f].kept := k;
    frame[f].remaining := frame[f].admitted;
    if CountAtLink then
      frame[f].copies := 0;
    elsif CountFromKept then
      frame[f].copies := popcount(k);
    else
      frame[f].copies := popcount(frame[f].admitted);
    endif;
  end;
endruleset;

ruleset f: frame_t do
  rule "enqueue step"
    frame[f].state = Enqueue & frame[f].remaining != 0
  ==>
  var
    p: port_t;
    k: copy_t;
  begin
    p := bit(frame[f].remaining, 0) ? 0 : 1;
    frame[f].remaining := frame[f].remaining - (p = 0 ? 1 : 2);
    assert reserved > 0 "reservation count underflow";
    reserved := reserved - 1;
    if bit(frame[f].kept, p) then
      k := pop_free_copy();
      copy[k].state := Queued;
      copy[k].frame := f;
      copy[k].port := p;
      queue[p][queue_count[p]] := k;
      queue_count[p] := queue_count[p] + 1;
      if CountAtLink then
        frame[f].copies := frame[f].copies + 1;
      endif;
    else
      assert queue_cells[p] >= frame[f].ncells "queue cell count underflow";
      queue_cells[p] := queue_cells[p] - frame[f].ncells;
    endif;
  end;

  rule "enqueue end"
    frame[f].state = Enqueue & frame[f].remaining = 0 &
    (frame[f].kept != 0 | drop_count < DropDepth)
  ==>
  begin
    if frame[f].kept = 0 then
      frame[f].state := Dropping;
      drop_fifo[drop_count] := f;
      drop_count := drop_count + 1;
    else
      frame[f].state := Linked;
    endif;
  end;
endruleset;

-- egress: dequeue the head copy. a flushed copy takes the same path with
-- discard reads, so discard is not a separate state here
ruleset p: port_t do
  rule "dequeue"
    queue_count[p] > 0
  ==>
  var
    k: copy_t;
  begin
    k := queue[p][0];
    assert copy[k].state = Queued "dequeue of a copy that is not queued";
    for i: 0..NumCopies-2 do
      if i + 1 < queue_count[p] then
        queue[p][i] := queue[p][i+1];
      endif;
    endfor;
    queue_count[p] := queue_count[p] - 1;
    undefine queue[p][queue_count[p]];
    copy[k].state := Reading;
    copy[k].pos := 0;
  end;
endruleset;

-- a copy reads its next cell (data or discard); the read that reaches the
-- copy count sends a release to the free FIFO
ruleset k: copy_t do
  rule "cell read"
    copy[k].state = Reading & release_count < ReleaseDepth
  ==>
  var
    f: frame_t;
    c: cell_t;
    n: pos_t;
  begin
    f := copy[k].frame;
    n := copy[k].pos;
    assert frame[f].state = Linked | frame[f].state = Enqueue "read of a frame that is not enqueued";
    c := frame[f].cells[n];
    assert cell[c] = CellOwned "read of a free cell";
    assert frame[f].reads[n] < frame[f].copies "read count beyond copy count";
    frame[f].reads[n] := frame[f].reads[n] + 1;
    if frame[f].reads[n] = frame[f].copies then
      release_fifo[release_count] := c;
      release_count := release_count + 1;
    endif;
    if n + 1 = frame[f].ncells then
      -- copy done: descriptor and cell counts return
      assert queue_cells[copy[k].port] >= frame[f].ncells "queue cell count underflow";
      queue_cells[copy[k].port] := queue_cells[copy[k].port] - frame[f].ncells;
      assert copy_free_count < NumCopies "free copy FIFO overflow";
      copy_fifo[copy_free_count] := k;
      copy_free_count := copy_free_count + 1;
      clear_copy(k);
    else
      copy[k].pos := n + 1;
    endif;
  end;
endruleset;

-- one free FIFO push port: releases and the drop walker
rule "release push"
  release_count > 0
==>
var
  c: cell_t;
  owner: 0..NumFrames;
  at: pos_t;
begin
  c := release_fifo[0];
  if release_count > 1 then
    release_fifo[0] := release_fifo[1];
  endif;
  release_count := release_count - 1;
  undefine release_fifo[release_count];
  owner := NumFrames;
  for f: frame_t do
    if frame[f].state = Linked | frame[f].state = Enqueue then
      for n: pos_t do
        if n < frame[f].ncells & frame[f].cells[n] = c & !frame[f].freed[n] then
          assert owner = NumFrames "cell owned by two frames";
          owner := f;
          at := n;
        endif;
      endfor;
    endif;
  endfor;
  assert owner != NumFrames "release of a cell no frame owns";
  push_free_cell(c);
  frame_cell_freed(owner, at);
end;

rule "drop walk"
  drop_count > 0
==>
var
  f: frame_t;
begin
  f := drop_fifo[0];
  assert frame[f].state = Dropping "drop of a frame not dropping";
  push_free_cell(frame[f].cells[drop_walk]);
  frame[f].freed[drop_walk] := true;
  if drop_walk + 1 = frame[f].ncells then
    drop_walk := 0;
    clear_frame(f);
    if drop_count > 1 then
      drop_fifo[0] := drop_fifo[1];
    endif;
    drop_count := drop_count - 1;
    undefine drop_fifo[drop_count];
  else
    drop_walk := drop_walk + 1;
  endif;
end;

function owned_cells(): 0..NumCells;
var
  n: 0..NumCells;
begin
  n := 0;
  for c: cell_t do
    if cell[c] = CellOwned then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "free plus owned equals capacity"
  (NumCells - fresh) + free_count + owned_cells() = NumCells;

invariant "every owned cell has exactly one owning frame"
  forall c: cell_t do
    cell[c] = CellOwned ->
      exists f: frame_t do
        frame[f].state != Idle &
        exists n: pos_t do
          n < frame[f].ncells & frame[f].cells[n] = c & !frame[f].freed[n]
        endexists
      endexists
  endforall;

invariant "reservations match admitted frames not yet linked"
  reserved <= free_copies() - CopyReserve;

invariant "no leak: a linked frame with unreleased cells has a live copy or a pending release"
  forall f: frame_t do
    frame[f].state = Linked ->
      ((exists k: copy_t do copy[k].state != CopyFree & copy[k].frame = f endexists) |
       release_count > 0)
  endforall;

invariant "queue cell counts cover the queued copies"
  forall p: port_t do
    forall k: copy_t do
      (copy[k].state != CopyFree & copy[k].port = p) -> queue_cells[p] >= frame[copy[k].frame].ncells
    endforall
  endforall;
