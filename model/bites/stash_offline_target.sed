s/^  if t = txn\[l\]\.requester | mode\[t\] != MODE_ONLINE then$/  if t = txn[l].requester then/
