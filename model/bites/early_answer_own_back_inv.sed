/^function WaitsForWay/,/^end;/s/^  if txn\[l\]\.phase != PH_LOOKUP | victim_bi\[l\]\.active | offline_bi\[l\]\.active then$/  if txn[l].phase != PH_LOOKUP then/
