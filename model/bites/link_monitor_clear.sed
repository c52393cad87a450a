/^procedure SocketInvalid/,/^end;/{
  /^    ClearMonitor(a);$/d
}
