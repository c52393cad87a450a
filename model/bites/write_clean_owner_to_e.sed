/^function CleanState/,/^end;/s/^  return AS_S;$/  return AS_E;/
