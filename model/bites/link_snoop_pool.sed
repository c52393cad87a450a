s/^  bsnp\[BP_SOCKET\]\.valid & lsnp\.phase = LS_NONE$/& \& txn.phase = PH_IDLE/
