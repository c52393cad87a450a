`verilator_config

// Sizes in the package serve every unit, and no one build reads them all
lint_off -rule UNUSEDPARAM -file "*rtl/fb_pkg.sv"

// The line helpers each return one field of a whole address, so the other bits go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/fb_pkg.sv" -match "*Bits of function variable are not used*"

// The synchronizer chain is clocked and also cleared by the raw reset, which is its job
lint_off -rule SYNCASYNCNET -file "*rtl/fb_rst_sync.sv"
