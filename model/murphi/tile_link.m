-- Four-phase link wires of both protocol models, included where the alias l names one link

-- A wire copies its register one step at a time, in any interleaving with the
-- rest of the model, which covers any number of retiming slices
rule "request travels"
  l.wire_req != l.sender_req
==>
begin
  l.wire_req := l.sender_req;
endrule;

rule "acknowledge travels"
  l.wire_ack != l.receiver_ack
==>
begin
  l.wire_ack := l.receiver_ack;
  if !l.receiver_ack then undefine l.data; endif;
endrule;

rule "sender sees acknowledge"
  l.wire_ack & l.sender_req
==>
begin
  l.sender_req := false;
endrule;

rule "receiver sees request fall"
  !l.wire_req & l.receiver_ack
==>
begin
  l.receiver_ack := false;
endrule;

-- (sender_req, wire_req, receiver_ack, wire_ack) walks 0000, 1000, 1100, 1110,
-- 1111, 0111, 0011, 0001 and back to 0000, which are the words that never
-- rise, or never fall, from left to right.
invariant "four-phase order"
  (l.wire_req -> l.sender_req) & (l.receiver_ack -> l.wire_req) & (l.wire_ack -> l.receiver_ack) |
  (l.sender_req -> l.wire_req) & (l.wire_req -> l.receiver_ack) & (l.receiver_ack -> l.wire_ack);
