`verilator_config

lint_off -rule UNDRIVEN -file "*rtl/common/rdm_*_if.sv"      // a lone unit's input interfaces have no driver until the top connects them
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_*_if.sv"  // a lone unit's output interfaces have no reader until the top connects them
