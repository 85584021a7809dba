`verilator_config

// The shared include defines every size and code of the block, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*" -match "*gx_params*"
