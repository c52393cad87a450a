/^procedure StashSharedUnique/,/^end;/{
  s/^  SetUnique(txn\[l\]\.target);$/  sf.state := DIR_SC; undefine sf.owner; for a: Agent do sf.sharers[a] := a = txn[l].target; endfor;/
  s/^  txn\[l\]\.stash_unique := true;$/  txn[l].stash_unique := false;/
}
