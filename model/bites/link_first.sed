s/^    if need != RQ_NONE then$/    if need != RQ_NONE \& need != RQ_UPGRADE then/
s/^    txn\.finish := FIN_COMP_UPGRADE;$/&\n    if socket = SK_S then SendLinkRequest(RQ_UPGRADE); endif;/
/^procedure LinkAnswered/,/^end;/{
  s/^  txn\.phase := PH_LOOKUP;$/  if txn.finish = FIN_COMP_UPGRADE then txn.phase := PH_WAIT; if SnoopsDone() then Finalize(); endif; else txn.phase := PH_LOOKUP; endif;/
}
