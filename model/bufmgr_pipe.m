-- one "cycle" firing is one core cycle. even cycles are write slots and release
-- slots, odd cycles read slots. a release step issues the count and link reads
-- of one cell in a release slot and executes two cycles later, in the next
-- release slot, where it also issues the next cell from the link it read. RAM
-- reads sample before the writes of their cycle. copy reads, release requests,
-- frame starts, drops and enqueues fall between cycles.

const
  NumCells: 3;
  NumFrames: 2;
  MaxFrameCells: 2;
  MaxCopies: 2;
  -- the scheduler's request register and the walk's own
  RequestDepth: 2;
  -- decisions, each true in the design; false gives the counterexample
  UseBypass: true;
  ZeroAtFree: true;
  ReleaseFirst: true;
  HoldUntilRead: true;

type
  cell_t: 0..NumCells-1;
  frame_t: 0..NumFrames-1;
  pos_t: 0..MaxFrameCells-1;
  ncell_t: 0..MaxFrameCells;
  count_t: 0..MaxCopies;
  copies_t: 1..MaxCopies;
  copy_t: 0..MaxCopies-1;
  fifo_t: 0..NumCells;

  frame_e: enum { Idle, Building, Dropping, Linked };

  -- a copy reads its cells in order, then asks once for its release
  copy_rec: record
    read: ncell_t;
    next: cell_t;
    requested: boolean;
  end;

  -- reference state, not hardware, except the copy reads
  frame_rec: record
    state: frame_e;
    cells: array [pos_t] of cell_t;
    ncells: ncell_t;
    copies: copies_t;
    copy: array [copy_t] of copy_rec;
    released: array [pos_t] of count_t;
    freed: array [pos_t] of boolean;
    dropped: ncell_t;
  end;

  -- a request carries the head cell and both counts; frame is for the checks
  request_rec: record
    frame: frame_t;
    head: cell_t;
    ncells: ncell_t;
    copies: copies_t;
  end;

  stage_t: record
    valid: boolean;
    frame: frame_t;
    pos: pos_t;
    cell: cell_t;
    last: boolean;
    count: count_t;
    link: cell_t;
  end;

  prev_t: record
    valid: boolean;
    cell: cell_t;
    count: count_t;
  end;

  walk_t: record
    busy: boolean;
    left: ncell_t;
    copies: copies_t;
  end;

var
  phase: 0..1;
  count: array [cell_t] of count_t;
  link: array [cell_t] of cell_t;
  owned: array [cell_t] of boolean;
  fifo: array [0..NumCells-1] of cell_t;
  fifo_count: fifo_t;
  request: array [0..RequestDepth-1] of request_rec;
  request_count: 0..RequestDepth;
  walk: walk_t;
  s1: stage_t;
  s2: stage_t;
  prev: prev_t;
  frame: array [frame_t] of frame_rec;
  count_writes: 0..2;
  pushes: 0..2;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_frame(f: frame_t);
begin
  undefine frame[f];
  frame[f].state := Idle;
end;

procedure write_count(c: cell_t; v: count_t);
begin
  count_writes := count_writes + 1;
  assert count_writes = 1 "two release count writes in one cycle";
  count[c] := v;
end;

procedure push_free(c: cell_t);
begin
  pushes := pushes + 1;
  assert pushes = 1 "two free FIFO pushes in one cycle";
  assert owned[c] "free of a free cell";
  assert fifo_count < NumCells "free FIFO overflow";
  owned[c] := false;
  fifo[fifo_count] := c;
  fifo_count := fifo_count + 1;
end;

function pop_free(): cell_t;
var
  c: cell_t;
begin
  c := fifo[0];
  for i: 0..NumCells-2 do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i+1];
    endif;
  endfor;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
  return c;
end;

function frame_done(f: frame_t): boolean;
begin
  return (forall n: pos_t do n < frame[f].ncells -> frame[f].freed[n] endforall) &
         (forall k: copy_t do
            k < frame[f].copies -> (frame[f].copy[k].requested &
                                    frame[f].copy[k].read = frame[f].ncells)
          endforall);
end;

-- one core cycle; al is the frame that takes the head of the free FIFO in the
-- write slot, NumFrames for none
procedure step(al: 0..NumFrames);
var
  f: frame_t;
  n: pos_t;
  c: cell_t;
  ac: cell_t;
  base: count_t;
  next: count_t;
  issue: boolean;
  start: boolean;
  n1: stage_t;
  np: prev_t;
  nf: frame_t;
  nn: pos_t;
  nc: cell_t;
  nlast: boolean;
  dropping: boolean;
  old_count: array [cell_t] of count_t;
  old_link: array [cell_t] of cell_t;
begin
  old_count := count;
  old_link := link;
  count_writes := 0;
  pushes := 0;
  clear_stage(n1);
  np := prev;
  issue := false;
  start := false;

  -- execute: count update, free, and the next cell of the walk
  if s2.valid then
    f := s2.frame;
    n := s2.pos;
    c := s2.cell;
    assert owned[c] & frame[f].cells[n] = c & !frame[f].freed[n]
      "release of a cell the copy does not own";
    if UseBypass & prev.valid & prev.cell = c then
      base := prev.count;
    else
      base := s2.count;
    endif;
    assert base < walk.copies "release count reached the copy count before the release";
    next := base + 1;
    frame[f].released[n] := frame[f].released[n] + 1;
    assert next = frame[f].released[n] "release count differs from releases performed";
    if next = walk.copies then
      if ZeroAtFree then
        write_count(c, 0);
      endif;
      np.count := 0;
      push_free(c);
      frame[f].freed[n] := true;
    else
      write_count(c, next);
      np.count := next;
    endif;
    np.valid := true;
    np.cell := c;
    if s2.last then
      assert n + 1 = frame[f].ncells "release walk ended early";
      walk.busy := false;
      undefine walk.left;
      undefine walk.copies;
    else
      assert n + 1 < frame[f].ncells "release walk ran past the last cell";
      issue := true;
      nf := f;
      nn := n + 1;
      nc := s2.link;
      nlast := walk.left = 1;
      walk.left := walk.left - 1;
    endif;
  elsif phase = 0 then
    np.valid := false;
    undefine np.cell;
    undefine np.count;
  endif;

  -- a new walk starts in a release slot the current walk does not use
  if phase = 0 & !issue & !walk.busy & request_count > 0 then
    issue := true;
    start := true;
    nf := request[0].frame;
    nn := 0;
    nc := request[0].head;
    nlast := request[0].ncells = 1;
    walk.busy := true;
    walk.left := request[0].ncells - 1;
    walk.copies := request[0].copies;
    for i: 0..RequestDepth-2 do
      if i + 1 < request_count then
        request[i] := request[i+1];
      endif;
    endfor;
    request_count := request_count - 1;
    undefine request[request_count];
  endif;

  -- issue: reads sample the RAMs before this cycle's writes
  if issue then
    assert owned[nc] & frame[nf].cells[nn] = nc & !frame[nf].freed[nn]
      "release of a cell the copy does not own";
    n1.valid := true;
    n1.frame := nf;
    n1.pos := nn;
    n1.cell := nc;
    n1.last := nlast;
    n1.count := old_count[nc];
    if !nlast then
      n1.link := old_link[nc];
    endif;
  endif;

  -- write slot: allocation takes the free FIFO head and writes the link of the
  -- frame's previous cell
  if al != NumFrames then
    f := al;
    n := frame[f].ncells;
    ac := pop_free();
    assert !owned[ac] "allocation of an owned cell";
    assert count[ac] = 0 "allocated cell has a stale release count";
    if !ZeroAtFree then
      write_count(ac, 0);
    endif;
    owned[ac] := true;
    if n > 0 then
      link[frame[f].cells[n-1]] := ac;
    endif;
    frame[f].cells[n] := ac;
    frame[f].released[n] := 0;
    frame[f].freed[n] := false;
    frame[f].ncells := n + 1;
  endif;

  -- the drop walker returns one cell a cycle, in cycles without a freeing release
  dropping := false;
  for g: frame_t do
    if frame[g].state = Dropping & !dropping & (pushes = 0 | !ReleaseFirst) then
      dropping := true;
      push_free(frame[g].cells[frame[g].dropped]);
      frame[g].freed[frame[g].dropped] := true;
      frame[g].dropped := frame[g].dropped + 1;
      if frame[g].dropped = frame[g].ncells then
        clear_frame(g);
      endif;
    endif;
  endfor;

  for g: frame_t do
    if frame[g].state = Linked & frame_done(g) then
      clear_frame(g);
    endif;
  endfor;

  s2 := s1;
  s1 := n1;
  prev := np;
  phase := 1 - phase;
end;

startstate "reset"
begin
  -- the post-reset walk leaves every count at zero and every cell in the FIFO
  phase := 0;
  for c: cell_t do
    count[c] := 0;
    owned[c] := false;
    fifo[c] := c;
  endfor;
  fifo_count := NumCells;
  undefine link;
  undefine request;
  request_count := 0;
  undefine walk;
  walk.busy := false;
  clear_stage(s1);
  clear_stage(s2);
  undefine prev;
  prev.valid := false;
  for f: frame_t do
    clear_frame(f);
  endfor;
  count_writes := 0;
  pushes := 0;
end;

ruleset f: frame_t do
  rule "frame start"
    frame[f].state = Idle
  ==>
  begin
    frame[f].state := Building;
    frame[f].ncells := 0;
  end;

  rule "frame drop"
    frame[f].state = Building & frame[f].ncells > 0
  ==>
  begin
    frame[f].state := Dropping;
    frame[f].dropped := 0;
  end;
endruleset;

ruleset f: frame_t; k: copies_t do
  rule "enqueue"
    frame[f].state = Building & frame[f].ncells > 0
  ==>
  begin
    frame[f].state := Linked;
    frame[f].copies := k;
    for j: copy_t do
      if j < k then
        frame[f].copy[j].read := 0;
        frame[f].copy[j].requested := false;
      endif;
    endfor;
  end;
endruleset;

-- a copy reads its next cell through the link RAM read port of the read slot;
-- the link words of a linked frame no longer change, so the slot is not modeled
ruleset f: frame_t; k: copy_t do
  rule "cell read"
    frame[f].state = Linked & k < frame[f].copies &
    frame[f].copy[k].read < frame[f].ncells
  ==>
  var
    n: pos_t;
    c: cell_t;
  begin
    n := frame[f].copy[k].read;
    if n = 0 then
      c := frame[f].cells[0];
    else
      c := frame[f].copy[k].next;
    endif;
    assert owned[c] & frame[f].cells[n] = c & !frame[f].freed[n]
      "read of a cell the copy does not own";
    if n + 1 < frame[f].ncells then
      frame[f].copy[k].next := link[c];
    else
      undefine frame[f].copy[k].next;
    endif;
    frame[f].copy[k].read := n + 1;
  end;

  -- the MAC's sent or aborted report, a flush or a drop: all three wait for the
  -- copy's last read and make the same request
  rule "release request"
    frame[f].state = Linked & k < frame[f].copies & !frame[f].copy[k].requested &
    (frame[f].copy[k].read = frame[f].ncells | !HoldUntilRead) &
    request_count < RequestDepth
  ==>
  begin
    request[request_count].frame := f;
    request[request_count].head := frame[f].cells[0];
    request[request_count].ncells := frame[f].ncells;
    request[request_count].copies := frame[f].copies;
    request_count := request_count + 1;
    frame[f].copy[k].requested := true;
  end;
endruleset;

ruleset al: 0..NumFrames do
  rule "cycle"
    al = NumFrames |
    (phase = 0 & frame[al].state = Building & frame[al].ncells < MaxFrameCells &
     fifo_count > 0)
  ==>
  begin
    step(al);
  end;
endruleset;

invariant "an owned cell is held by exactly one frame position"
  forall c: cell_t do
    owned[c] ->
      exists f: frame_t do
        frame[f].state != Idle &
        exists n: pos_t do
          n < frame[f].ncells & frame[f].cells[n] = c & !frame[f].freed[n]
        endexists
      endexists
  endforall;

invariant "every cell is either owned or in the free FIFO, once"
  forall c: cell_t do
    owned[c] !=
      exists i: 0..NumCells-1 do i < fifo_count & fifo[i] = c endexists
  endforall &
  forall i: 0..NumCells-1 do
    forall j: 0..NumCells-1 do
      (i < j & j < fifo_count) -> fifo[i] != fifo[j]
    endforall
  endforall;

invariant "a free cell has a zero release count"
  ZeroAtFree ->
    forall c: cell_t do
      !owned[c] -> count[c] = 0
    endforall;

invariant "no leak: a frame whose copies all asked for release has a walk under way"
  forall f: frame_t do
    (frame[f].state = Linked &
     forall k: copy_t do k < frame[f].copies -> frame[f].copy[k].requested endforall &
     exists n: pos_t do n < frame[f].ncells & !frame[f].freed[n] endexists) ->
      (walk.busy | request_count > 0 | s1.valid | s2.valid)
  endforall;
