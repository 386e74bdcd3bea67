`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/common/rdm_pkg.sv"              // shared constants, each unit uses only its own
lint_off -rule PINCONNECTEMPTY -file "*rtl/common/rdm_ram_2p_macro.sv" // the write port's A_DOUT has no reader
lint_off -rule UNUSEDSIGNAL -file "*dv/macros/*" -match "*BIST*"       // the macro models do not implement BIST
lint_off -rule UNUSEDSIGNAL -file "*dv/macros/*" -match "*B_CLK*"      // two-port models run both ports on A_CLK
lint_off -rule UNUSEDPARAM -file "*rtl/common/rdm_ram_2p.sv" -match "*ALLOW_COLLISION*" // read only by the bound collision checker
