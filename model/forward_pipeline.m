-- =============================================================================
-- forward_pipeline.m : forward decision against selection updates, per cycle
-- =============================================================================

const
  -- The CRC result of a packet reaches the word holding its T column when
  -- that word is at stage CRC_STAGE.
  CRC_STAGE      : 2;
  DECISION_STAGE : 2;

  -- Within one word, ends and the start are taken in column order.
  COLUMN_ORDER   : true;

  SEQS           : 2;

type
  stage_t : 0..CRC_STAGE;
  id_t    : 0..3;
  seq_t   : 0..SEQS-1;
  kind_t  : enum { TARGET, CONFIG, SCAN };

  header_t : record
    kind : kind_t;
    id   : id_t;
  end;

  -- Events of one word in column order: the end of the packet already open,
  -- the start of a new packet, and the end of that new packet. The CRC flags
  -- and the expected decision are set at input, but the pipeline reads the
  -- CRC flags only at CRC_STAGE.
  word_t : record
    valid          : boolean;
    end_open       : boolean;
    crc_open       : boolean;
    start          : boolean;
    header         : header_t;
    seq            : seq_t;
    expect_forward : boolean;
    forward        : boolean;
    end_new        : boolean;
    crc_new        : boolean;
  end;

  selection_t : record
    selected : boolean;
    id       : id_t;
  end;

  open_t : record
    valid   : boolean;
    header  : header_t;
    forward : boolean;
  end;

var
  stage          : array [stage_t] of word_t;
  design         : selection_t;
  design_open    : open_t;
  reference      : selection_t;
  reference_open : open_t;
  input_seq      : seq_t;
  decision_seq   : seq_t;

-- =============================================================================
-- Selection rules
-- =============================================================================

function forwards(s : selection_t; h : header_t) : boolean;
begin
  switch h.kind
    case CONFIG: return !(s.selected & s.id = 0);
    case SCAN:   return !s.selected;
  else
    return true;
  end;
end;

-- A good TARGET selects or deselects, an acted-on CONFIG assigns the ID and
-- deselects. A bad CRC changes nothing.
procedure apply_end(var s : selection_t; var o : open_t; crc_good : boolean);
begin
  assert o.valid "end without an open packet";
  if crc_good then
    switch o.header.kind
      case TARGET:
        s.selected := (o.header.id = s.id);
      case CONFIG:
        if !o.forward then
          s.id := o.header.id;
          s.selected := false;
        end;
    else
    end;
  end;
  undefine o;
  o.valid := false;
end;

-- =============================================================================
-- Pipeline
-- =============================================================================

procedure decide(var w : word_t);
begin
  if w.seq != decision_seq then error "packet lost or decided twice"; end;
  decision_seq := (decision_seq + 1) % SEQS;
  w.forward := forwards(design, w.header);
  if w.forward != w.expect_forward then
    error "decision did not see the selection of every earlier packet";
  end;
end;

procedure crc_stage(var w : word_t);
begin
  if w.valid then
    if DECISION_STAGE = CRC_STAGE & !COLUMN_ORDER & w.start then decide(w); end;
    if w.end_open then apply_end(design, design_open, w.crc_open); end;
    if w.start then
      if DECISION_STAGE = CRC_STAGE & COLUMN_ORDER then decide(w); end;
      design_open.valid := true;
      design_open.header := w.header;
      design_open.forward := w.forward;
    end;
    if w.end_new then apply_end(design, design_open, w.crc_new); end;
  end;
end;

procedure tick(w : word_t);
begin
  -- Decisions before the CRC stage read the selection register as it is
  if DECISION_STAGE < CRC_STAGE then
    if stage[DECISION_STAGE].valid & stage[DECISION_STAGE].start then
      decide(stage[DECISION_STAGE]);
    end;
  end;

  crc_stage(stage[CRC_STAGE]);

  for s : stage_t do
    if s < CRC_STAGE then
      stage[CRC_STAGE - s] := stage[CRC_STAGE - s - 1];
    end;
  end;
  stage[0] := w;
end;

-- =============================================================================
-- Input words
-- =============================================================================

-- Shapes: 0 no event, 1 end, 2 start, 3 end and start, 4 start and end,
-- 5 end, start and end.
ruleset shape : 0..5; kind : kind_t; id : 1..2; crc_open : boolean; crc_new : boolean do
  rule "word arrives"
    -- an end needs an open packet, a start needs none open before it
    (shape = 0
     | ((shape = 1 | shape = 3 | shape = 5) = reference_open.valid))
    & (shape = 1 | shape = 3 | shape = 5 | !crc_open)
    & (shape = 4 | shape = 5 | !crc_new)
    & ((shape >= 2 & kind = TARGET) | id = 1)
    & (shape >= 2 | kind = SCAN)
  ==>
  var w : word_t;
  begin
    undefine w;
    w.valid := (shape != 0);
    if w.valid then
      w.end_open := (shape = 1 | shape = 3 | shape = 5);
      w.start := (shape >= 2);
      w.end_new := (shape = 4 | shape = 5);
      if w.end_open then
        w.crc_open := crc_open;
        apply_end(reference, reference_open, crc_open);
      end;
      if w.start then
        w.header.kind := kind;
        if kind != SCAN then w.header.id := id; end;
        w.seq := input_seq;
        input_seq := (input_seq + 1) % SEQS;
        w.expect_forward := forwards(reference, w.header);
        reference_open.valid := true;
        reference_open.header := w.header;
        reference_open.forward := w.expect_forward;
      end;
      if w.end_new then
        w.crc_new := crc_new;
        apply_end(reference, reference_open, crc_new);
      end;
    end;
    tick(w);
  end;
end;

-- =============================================================================
-- Start and properties
-- =============================================================================

startstate "reset"
begin
  undefine stage;
  for s : stage_t do
    stage[s].valid := false;
  end;
  design.selected := true;
  design.id := 0;
  undefine design_open;
  design_open.valid := false;
  reference.selected := true;
  reference.id := 0;
  undefine reference_open;
  reference_open.valid := false;
  input_seq := 0;
  decision_seq := 0;
end;

-- A packet holds a decision exactly once it has passed the decision stage.
invariant "decision present past the decision stage only"
  forall s : stage_t do
    (stage[s].valid & stage[s].start)
    -> (isundefined(stage[s].forward) = (s <= DECISION_STAGE))
  end;
