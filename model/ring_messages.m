-- =============================================================================
-- ring_messages.m : ATE and three devices, packets and flow words
-- =============================================================================

const
  DEVICES         : 3;
  LINK_SLOTS      : 1;
  FORWARD_SLOTS   : 2;
  RECORD_SLOTS    : 2;
  RESPONSE_SLOTS  : 2;
  MAX_OUTSTANDING : 2;
  TAGS            : 4;

  -- Switches for the variants in the model document
  KEEP_TARGET_RULE : true;
  HOLD_RELEASE     : true;
  CHECK_PROGRESS   : true;

type
  node_t   : 0..DEVICES;
  device_t : 1..DEVICES;
  id_t     : 0..DEVICES;
  tag_t    : 0..TAGS-1;

  word_kind_t : enum { HEAD, TAIL, XOFF, XON };
  packet_t    : enum { CONFIG, TARGET, SCAN, CONFIGR, TARGETR, SCANR };

  -- A packet is a HEAD word (its S column) and a TAIL word (CRC and T).
  -- Origin and tag are ghost fields used only by the checks.
  word_t : record
    kind   : word_kind_t;
    packet : packet_t;
    id     : id_t;
    origin : node_t;
    tag    : tag_t;
  end;

  link_t : record
    count : 0..LINK_SLOTS;
    slot  : array [0..LINK_SLOTS-1] of word_t;
  end;

  entry_t : record
    packet : packet_t;
    tag    : tag_t;
    device : id_t;
  end;

  device_state_t : record
    id         : id_t;
    selected   : boolean;

    -- receive side
    rx_open    : boolean;
    rx_forward : boolean;
    rx_act     : boolean;
    rx_head    : word_t;
    rx_off     : boolean;

    -- forward FIFO
    fwd_count  : 0..FORWARD_SLOTS;
    fwd        : array [0..FORWARD_SLOTS-1] of word_t;

    -- records waiting to execute, responses waiting to leave
    rec_count  : 0..RECORD_SLOTS;
    rec        : array [0..RECORD_SLOTS-1] of entry_t;
    rsp_count  : 0..RESPONSE_SLOTS;
    rsp        : array [0..RESPONSE_SLOTS-1] of entry_t;
    own_off    : boolean;

    -- transmit side
    tx_open    : boolean;
    rsp_open   : boolean;
    priority   : boolean;
    tx_off     : boolean;
  end;

  ate_state_t : record
    configured : 0..DEVICES;
    target     : id_t;
    in_packet  : boolean;
    head       : word_t;
    next_tag   : tag_t;
    out_count  : 0..MAX_OUTSTANDING;
    out        : array [0..MAX_OUTSTANDING-1] of entry_t;
    rx_open    : boolean;
    rx_head    : word_t;
    rx_off     : boolean;
  end;

var
  link   : array [node_t] of link_t;
  device : array [device_t] of device_state_t;
  ate    : ate_state_t;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure push_link(var l : link_t; w : word_t);
begin
  assert l.count < LINK_SLOTS "link overflow";
  l.slot[l.count] := w;
  l.count := l.count + 1;
end;

procedure pop_link(var l : link_t);
begin
  for i : 0..LINK_SLOTS-1 do
    if i + 1 < LINK_SLOTS then l.slot[i] := l.slot[i+1]; end;
  end;
  undefine l.slot[LINK_SLOTS-1];
  l.count := l.count - 1;
end;

procedure push_forward(var d : device_state_t; w : word_t);
begin
  assert d.fwd_count < FORWARD_SLOTS "forward FIFO overflow";
  d.fwd[d.fwd_count] := w;
  d.fwd_count := d.fwd_count + 1;
end;

procedure pop_forward(var d : device_state_t);
begin
  for i : 0..FORWARD_SLOTS-1 do
    if i + 1 < FORWARD_SLOTS then d.fwd[i] := d.fwd[i+1]; end;
  end;
  undefine d.fwd[FORWARD_SLOTS-1];
  d.fwd_count := d.fwd_count - 1;
end;

procedure pop_record(var d : device_state_t);
begin
  for i : 0..RECORD_SLOTS-1 do
    if i + 1 < RECORD_SLOTS then d.rec[i] := d.rec[i+1]; end;
  end;
  undefine d.rec[RECORD_SLOTS-1];
  d.rec_count := d.rec_count - 1;
end;

procedure pop_response(var d : device_state_t);
begin
  for i : 0..RESPONSE_SLOTS-1 do
    if i + 1 < RESPONSE_SLOTS then d.rsp[i] := d.rsp[i+1]; end;
  end;
  undefine d.rsp[RESPONSE_SLOTS-1];
  d.rsp_count := d.rsp_count - 1;
end;

function response_for(p : packet_t) : packet_t;
begin
  switch p
    case CONFIG: return CONFIGR;
    case TARGET: return TARGETR;
    case SCAN:   return SCANR;
  else
    error "no response for a response";
  end;
end;

function is_response(p : packet_t) : boolean;
begin
  return p = CONFIGR | p = TARGETR | p = SCANR;
end;

function make_word(k : word_kind_t; p : packet_t; origin : node_t; tag : tag_t) : word_t;
var w : word_t;
begin
  undefine w;
  w.kind   := k;
  w.packet := p;
  w.origin := origin;
  w.tag    := tag;
  return w;
end;

function flow_word(off : boolean) : word_t;
var w : word_t;
begin
  undefine w;
  if off then w.kind := XOFF; else w.kind := XON; end;
  return w;
end;

-- Forward decision at the S column
function forwards(d : device_state_t; w : word_t) : boolean;
begin
  switch w.packet
    case CONFIG: return !(d.selected & d.id = 0);
    case SCAN:   return !d.selected;
  else
    return true;
  end;
end;

function acts(d : device_state_t; w : word_t) : boolean;
begin
  switch w.packet
    case CONFIG: return d.selected & d.id = 0;
    case SCAN:   return d.selected;
    case TARGET: return w.id = d.id;
  else
    return false;
  end;
end;

function pending(d : device_state_t) : boolean;
begin
  return d.rec_count > 0 | d.rsp_count > 0;
end;

-- XOFF held for the responses of a deselected device. With the release, the
-- hold lifts while a forwarded packet is open and the forward FIFO is empty,
-- so the ATE can send the rest of that packet.
function hold_off(d : device_state_t) : boolean;
begin
  if d.selected | !pending(d) then return false; end;
  if HOLD_RELEASE & d.tx_open & d.fwd_count = 0 then return false; end;
  return true;
end;

function flow_off(d : device_state_t) : boolean;
begin
  return d.own_off | d.rx_off | hold_off(d);
end;

-- A response starts at a packet boundary, never under a received XOFF, and
-- only when no forwarded word waits unless it has priority.
function response_may_start(d : device_state_t) : boolean;
begin
  return !d.tx_open & !d.rsp_open & d.rsp_count > 0 & !d.rx_off
         & (d.fwd_count = 0 | d.priority);
end;

-- =============================================================================
-- ATE
-- =============================================================================

procedure ate_send_head(p : packet_t; id : id_t; answer : id_t);
var w : word_t;
begin
  w := make_word(HEAD, p, 0, ate.next_tag);
  if p = CONFIG | p = TARGET then w.id := id; end;
  push_link(link[0], w);
  ate.in_packet := true;
  ate.head := w;
  ate.out[ate.out_count].packet := response_for(p);
  ate.out[ate.out_count].tag := ate.next_tag;
  ate.out[ate.out_count].device := answer;
  ate.out_count := ate.out_count + 1;
  ate.next_tag := (ate.next_tag + 1) % TAGS;
end;

function ate_may_send() : boolean;
begin
  return !ate.in_packet & !ate.rx_off & link[0].count < LINK_SLOTS
         & ate.out_count < MAX_OUTSTANDING;
end;

-- Each CONFIG reaches another device, so it waits like a TARGET naming
-- another device.
rule "ATE sends CONFIG"
  ate_may_send() & ate.configured < DEVICES
  & (!KEEP_TARGET_RULE | ate.out_count = 0)
==>
begin
  ate_send_head(CONFIG, ate.configured + 1, ate.configured + 1);
  ate.configured := ate.configured + 1;
end;

ruleset t : device_t do
  rule "ATE sends TARGET"
    ate_may_send() & ate.configured = DEVICES
    & (!KEEP_TARGET_RULE | t = ate.target | ate.out_count = 0)
  ==>
  begin
    ate_send_head(TARGET, t, t);
    ate.target := t;
  end;
end;

rule "ATE sends SCAN"
  ate_may_send() & ate.target != 0
==>
begin
  ate_send_head(SCAN, 0, ate.target);
end;

rule "ATE sends TAIL"
  ate.in_packet & !ate.rx_off & link[0].count < LINK_SLOTS
==>
begin
  push_link(link[0], make_word(TAIL, ate.head.packet, 0, ate.head.tag));
  ate.in_packet := false;
  undefine ate.head;
end;

rule "ATE receives"
  link[DEVICES].count > 0
==>
var
  w     : word_t;
  found : boolean;
  index : 0..MAX_OUTSTANDING;
begin
  w := link[DEVICES].slot[0];
  pop_link(link[DEVICES]);
  switch w.kind
    case XOFF, XON:
      ate.rx_off := (w.kind = XOFF);
    case HEAD:
      if ate.rx_open then error "ATE: HEAD inside a packet"; end;
      ate.rx_open := true;
      ate.rx_head := w;
    case TAIL:
      if !ate.rx_open then error "ATE: TAIL outside a packet"; end;
      if w.origin != ate.rx_head.origin | w.tag != ate.rx_head.tag
         | w.packet != ate.rx_head.packet then
        error "ATE: TAIL of another packet";
      end;
      if is_response(w.packet) then
        -- Responses in command order, or per device when the rule is broken
        found := false;
        index := 0;
        for i : 0..MAX_OUTSTANDING-1 do
          if !found & i < ate.out_count
             & (KEEP_TARGET_RULE | ate.out[i].device = w.origin) then
            found := true;
            index := i;
          end;
        end;
        if !found then error "ATE: response with none outstanding"; end;
        if ate.out[index].tag != w.tag | ate.out[index].packet != w.packet
           | ate.out[index].device != w.origin then
          error "ATE: response out of order, lost or duplicated";
        end;
        for i : 0..MAX_OUTSTANDING-1 do
          if i >= index & i + 1 < MAX_OUTSTANDING then ate.out[i] := ate.out[i+1]; end;
        end;
        undefine ate.out[MAX_OUTSTANDING-1];
        ate.out_count := ate.out_count - 1;
      elsif w.packet != TARGET then
        error "ATE: command came back without a device acting on it";
      end;
      ate.rx_open := false;
      undefine ate.rx_head;
  end;
end;

-- =============================================================================
-- Devices
-- =============================================================================

ruleset n : device_t do
  alias d : device[n]; inp : link[n-1]; outp : link[n] do

  -- Receive
  rule "device receives"
    inp.count > 0
    & !(inp.slot[0].kind = HEAD & forwards(d, inp.slot[0]) & d.fwd_count = FORWARD_SLOTS)
    & !(inp.slot[0].kind = TAIL & d.rx_open & d.rx_forward & d.fwd_count = FORWARD_SLOTS)
  ==>
  var w : word_t;
  begin
    w := inp.slot[0];
    pop_link(inp);
    switch w.kind
      case XOFF, XON:
        d.rx_off := (w.kind = XOFF);
      case HEAD:
        if d.rx_open then error "device: HEAD inside a packet"; end;
        d.rx_open := true;
        d.rx_forward := forwards(d, w);
        d.rx_act := acts(d, w);
        d.rx_head := w;
        if d.rx_forward then push_forward(d, w); end;
      case TAIL:
        if !d.rx_open then error "device: TAIL outside a packet"; end;
        if w.origin != d.rx_head.origin | w.tag != d.rx_head.tag then
          error "device: TAIL of another packet";
        end;
        if d.rx_forward then push_forward(d, w); end;
        if d.rx_act then
          if d.rec_count = RECORD_SLOTS then error "device: record buffer overflow"; end;
          d.rec[d.rec_count].packet := response_for(w.packet);
          d.rec[d.rec_count].tag := w.tag;
          d.rec[d.rec_count].device := n;
          d.rec_count := d.rec_count + 1;
        end;

        -- Selection changes at the end of a good TARGET or CONFIG
        if w.packet = TARGET then
          d.selected := (d.rx_head.id = d.id);
        elsif w.packet = CONFIG & d.rx_act then
          d.id := d.rx_head.id;
          d.selected := false;
        end;
        d.rx_open := false;
        undefine d.rx_head;
        undefine d.rx_forward;
        undefine d.rx_act;
    end;
  end;

  -- Execute
  rule "device executes a record"
    d.rec_count > 0 & d.rsp_count < RESPONSE_SLOTS
  ==>
  begin
    d.rsp[d.rsp_count] := d.rec[0];
    d.rsp_count := d.rsp_count + 1;
    pop_record(d);
    if d.rec_count = 0 then d.own_off := false; end;
  end;

  rule "device buffer passes the XOFF level"
    d.rec_count > 0 & !d.own_off
  ==>
  begin
    d.own_off := true;
  end;

  -- Flow word, in any slot, inside a packet too
  rule "device sends its flow state"
    flow_off(d) != d.tx_off & outp.count < LINK_SLOTS
  ==>
  begin
    d.tx_off := flow_off(d);
    push_link(outp, flow_word(d.tx_off));
  end;

  -- Own response
  rule "device starts a response"
    response_may_start(d) & outp.count < LINK_SLOTS
  ==>
  begin
    push_link(outp, make_word(HEAD, d.rsp[0].packet, n, d.rsp[0].tag));
    d.rsp_open := true;
    d.priority := false;
  end;

  rule "device ends a response"
    d.rsp_open & outp.count < LINK_SLOTS
  ==>
  begin
    push_link(outp, make_word(TAIL, d.rsp[0].packet, n, d.rsp[0].tag));
    d.rsp_open := false;
    pop_response(d);
  end;

  -- Forwarded words
  rule "device forwards a word"
    !d.rsp_open & d.fwd_count > 0 & outp.count < LINK_SLOTS
    & (d.tx_open | !response_may_start(d))
  ==>
  var w : word_t;
  begin
    w := d.fwd[0];
    pop_forward(d);
    if d.tx_open then
      if w.kind != TAIL then error "device: forwarded HEAD inside a packet"; end;
      d.tx_open := false;
      if HOLD_RELEASE & !d.selected & pending(d) then d.priority := true; end;
    else
      if w.kind != HEAD then error "device: forwarded TAIL outside a packet"; end;
      d.tx_open := true;
    end;
    push_link(outp, w);
  end;

  end;
end;

-- =============================================================================
-- Start and properties
-- =============================================================================

startstate "reset"
begin
  undefine link;
  for i : node_t do
    link[i].count := 0;
  end;
  undefine device;
  for n : device_t do
    device[n].id := 0;
    device[n].selected := true;
    device[n].rx_open := false;
    device[n].rx_off := false;
    device[n].fwd_count := 0;
    device[n].rec_count := 0;
    device[n].rsp_count := 0;
    device[n].own_off := false;
    device[n].tx_open := false;
    device[n].rsp_open := false;
    device[n].priority := false;
    device[n].tx_off := false;
  end;
  undefine ate;
  ate.configured := 0;
  ate.target := 0;
  ate.in_packet := false;
  ate.next_tag := 0;
  ate.out_count := 0;
  ate.rx_open := false;
  ate.rx_off := false;
end;

invariant "a response in progress is a queued response"
  forall n : device_t do
    device[n].rsp_open -> device[n].rsp_count > 0
  end;

-- From every state the ATE can still get all its responses. The check is
-- switched off for the variant whose ATE breaks the TARGET rule, which then
-- relies on deadlock detection alone to stay within five minutes.
liveness "every outstanding response can still arrive"
  !CHECK_PROGRESS | ate.out_count = 0;
