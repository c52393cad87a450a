/^function Cap/,/^end;/{
  s/^  if socket != SK_U & g = AS_E then$/  if false then/
}
