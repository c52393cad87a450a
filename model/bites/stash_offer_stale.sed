s/^  return s\.op\.kind = OP_COMPLETE & txn\[s\.op\.line\]\.stash & txn\[s\.op\.line\]\.offer_due;$/  return txn[s.op.line].stash \& (s.op.kind = OP_COMPLETE \& txn[s.op.line].offer_due | s.op.kind = OP_LOOKUP \& !s.hit_valid);/
s/^        txn\[l\]\.offer_due := true;$/        txn[l].offer_due := p4.hit_valid;/
