s/^  LookupDecide(l, r, op);$/&\n  if txn[l].stash = STASH_WAIT then SendOffer(l); endif;/
