`verilator_config

// Macros have no write mask, so the macro mapping of the single-port wrapper
// leaves wmask unread. The RAM checker requires it to be all ones there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/dfc_ram_sp.v" -match "*'wmask'*"

// Read bits of the tied-off macro columns past WIDTH are never used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/dfc_ram_*.v" -match "*'read_bus'*"

// Each frame end queue has more entries than its port can fill, so the
// full flag is never raised. The counter checker asserts the bound.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/dfc_len_fix.v" -match "*'queue_full'*"

// The flop form of the 1R1W wrapper has no live bits, so it leaves rst unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/dfc_ram_1r1w.v" -match "*'rst'*"
