`verilator_config

// with one slice no bit of the tile hash selects anything
lint_off -rule UNUSEDSIGNAL -file "*rtl/xbar/ctc_xbar.v" -match "*'hash'*"
