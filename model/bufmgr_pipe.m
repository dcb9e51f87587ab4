-- even cycles are write slots, odd cycles read slots. a read samples the count
-- RAM before the writes of its own cycle and executes two cycles later.

const
  NumCells: 3;
  MaxCopies: 3;
  UseBypass: true;
  ClearPrevOnIdle: true;
  ZeroAtAlloc: true;

type
  cell_t: 0..NumCells-1;
  count_t: 0..MaxCopies;
  copies_t: 1..MaxCopies;
  life_e: enum { Free, Live };

  stage_t: record
    valid: boolean;
    cell: cell_t;
    copies: copies_t;
    sample: count_t;
  end;

  prev_t: record
    valid: boolean;
    cell: cell_t;
    count: count_t;
  end;

var
  phase: 0..1;
  ram: array [cell_t] of count_t;
  s1: stage_t;
  s2: stage_t;
  prev: prev_t;
  -- reference state, not hardware
  life: array [cell_t] of life_e;
  copies: array [cell_t] of copies_t;
  issued: array [cell_t] of count_t;
  done: array [cell_t] of count_t;
  free_pushes: array [cell_t] of 0..1;
  -- free cell FIFO and never-used counter
  fresh: 0..NumCells;
  fifo: array [0..NumCells-1] of cell_t;
  fifo_count: 0..NumCells;
  pushes: 0..2;

procedure push_free(c: cell_t);
begin
  pushes := pushes + 1;
  assert pushes = 1 "two free FIFO pushes in one cycle";
  assert fifo_count < NumCells "free FIFO overflow";
  for i: 0..NumCells-1 do
    if i < fifo_count then
      assert fifo[i] != c "cell twice in the free FIFO";
    endif;
  endfor;
  fifo[fifo_count] := c;
  fifo_count := fifo_count + 1;
end;

function pop_free(): cell_t;
var
  c: cell_t;
begin
  if fresh < NumCells then
    c := fresh;
    fresh := fresh + 1;
  else
    assert fifo_count > 0 "allocation with no free cell";
    c := fifo[0];
    for i: 0..NumCells-2 do
      if i + 1 < fifo_count then
        fifo[i] := fifo[i+1];
      endif;
    endfor;
    fifo_count := fifo_count - 1;
    undefine fifo[fifo_count];
  endif;
  return c;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.cell;
  undefine s.copies;
  undefine s.sample;
end;

-- one clock cycle; rd = NumCells means no read, al = NumCells means no allocation
procedure step(rd: 0..NumCells; al: boolean; dr: 0..NumCells; cc: copies_t);
var
  base: count_t;
  next: count_t;
  c: cell_t;
  n1: stage_t;
  np: prev_t;
  sample: count_t;
begin
  pushes := 0;
  if rd != NumCells then
    sample := ram[rd];
  else
    undefine sample;
  endif;

  -- execute stage (cycle t+2 of the read in s2)
  np := prev;
  if s2.valid then
    c := s2.cell;
    assert life[c] = Live "read of a free cell";
    if UseBypass & prev.valid & prev.cell = c then
      base := prev.count;
    else
      base := s2.sample;
    endif;
    assert base < s2.copies "read count reached copy count before the read";
    done[c] := done[c] + 1;
    next := base + 1;
    assert next = done[c] "read count differs from reads performed";
    if next = s2.copies then
      assert free_pushes[c] = 0 "double free";
      ram[c] := 0;
      np.count := 0;
      life[c] := Free;
      free_pushes[c] := 1;
      push_free(c);
      undefine copies[c];
      issued[c] := 0;
      done[c] := 0;
    else
      ram[c] := next;
      np.count := next;
    endif;
    np.valid := true;
    np.cell := c;
  elsif phase = 1 & ClearPrevOnIdle then
    np.valid := false;
    undefine np.cell;
    undefine np.count;
  endif;

  -- issue stage: the sample is the RAM before this cycle's write
  clear_stage(n1);
  if rd != NumCells then
    n1.valid := true;
    n1.cell := rd;
    n1.copies := copies[rd];
    n1.sample := sample;
    issued[rd] := issued[rd] + 1;
  endif;

  -- allocation in the write slot
  if al then
    c := pop_free();
    assert life[c] = Free "allocation of an owned cell";
    if ZeroAtAlloc then
      ram[c] := 0;
    endif;
    life[c] := Live;
    copies[c] := cc;
    free_pushes[c] := 0;
  endif;

  -- a dropped frame returns a cell nobody reads, in a cycle without a release push
  if dr != NumCells then
    assert pushes = 0 "drop push collides with a release push";
    life[dr] := Free;
    undefine copies[dr];
    free_pushes[dr] := 1;
    push_free(dr);
  endif;

  s2 := s1;
  s1 := n1;
  prev := np;
  phase := 1 - phase;
end;

startstate "reset"
begin
  phase := 0;
  fresh := 0;
  fifo_count := 0;
  pushes := 0;
  for i: 0..NumCells-1 do
    undefine fifo[i];
  endfor;
  for c: cell_t do
    undefine ram[c];
    life[c] := Free;
    undefine copies[c];
    issued[c] := 0;
    done[c] := 0;
    free_pushes[c] := 0;
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  prev.valid := false;
  undefine prev.cell;
  undefine prev.count;
end;

-- environment: reads only in odd cycles, of live cells with copies left to
-- read; allocation only in even cycles, of free cells
ruleset rd: 0..NumCells; al: boolean; dr: 0..NumCells; cc: copies_t do
  rule "cycle"
    (rd = NumCells | (phase = 1 & life[rd] = Live & issued[rd] < copies[rd])) &
    (!al | (phase = 0 & (fresh < NumCells | fifo_count > 0))) &
    (al | cc = 1) &
    (dr = NumCells | (phase = 0 & life[dr] = Live & issued[dr] = 0 & dr != rd))
  ==>
  begin
    step(rd, al, dr, cc);
  end;
endruleset;

invariant "count never exceeds copy count"
  forall c: cell_t do
    life[c] = Live -> (!isundefined(ram[c]) & ram[c] <= done[c] & done[c] <= issued[c] & issued[c] <= copies[c])
  endforall;

invariant "free and live are exclusive"
  forall c: cell_t do
    (life[c] = Free -> issued[c] = 0) & (life[c] = Live -> free_pushes[c] = 0)
  endforall;

invariant "no leak: a fully read cell is freed once its reads drain"
  forall c: cell_t do
    (life[c] = Live & issued[c] = copies[c]) ->
      ((s1.valid & s1.cell = c) | (s2.valid & s2.cell = c))
  endforall;

function free_cells(): 0..NumCells;
var
  n: 0..NumCells;
begin
  n := 0;
  for c: cell_t do
    if life[c] = Free then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "free plus owned equals capacity"
  (NumCells - fresh) + fifo_count = free_cells();
