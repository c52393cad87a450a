/^ *agent\[a\]\[l\]\.state := CleanState(agent\[a\]\[l\]\.state);$/d
