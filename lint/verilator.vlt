`verilator_config

// Sizes in the package serve every unit, and no one build reads them all
lint_off -rule UNUSEDPARAM -file "*rtl/fb_pkg.sv"

// The line helpers each return one field of a whole address, so the other bits go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/fb_pkg.sv" -match "*Bits of function variable are not used*"

// The synchronizer chain is clocked and also cleared by the raw reset, which is its job
lint_off -rule SYNCASYNCNET -file "*rtl/fb_rst_sync.sv"

// The link unit is linted as a top of its own, where its reset is a port that the disable iff of
// its assertions also reads
lint_off -rule SYNCASYNCNET -file "*rtl/fb_link.sv" -match "*'rst_ni'*"

// Every lint run reads the whole file list, and a top without the tracker leaves the sizes of the
// tracker's package unread
lint_off -rule UNUSEDPARAM -file "*rtl/fb_trk_pkg.sv"
