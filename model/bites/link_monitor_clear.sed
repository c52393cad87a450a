/^procedure SocketInvalid/,/^end;/{
  /^    monitor\[a\] := false;$/d
}
