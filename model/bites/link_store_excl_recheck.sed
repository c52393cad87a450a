s/^  if op = RQ_STORE_EXCL & !monitor\[r\] then$/  if op = RQ_STORE_EXCL \& !monitor[r] \& !txn.link_ack \& !txn.line_valid then/
