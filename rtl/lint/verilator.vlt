`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/common/rdm_pkg.sv"              // shared constants, each unit uses only its own
lint_off -rule PINCONNECTEMPTY -file "*rtl/common/rdm_ram_2p_macro.sv" // the write port's A_DOUT has no reader
lint_off -rule UNUSEDSIGNAL -file "*dv/macros/*" -match "*BIST*"       // the macro models do not implement BIST
lint_off -rule UNUSEDSIGNAL -file "*dv/macros/*" -match "*B_CLK*"      // two-port models run both ports on A_CLK
lint_off -rule UNUSEDPARAM -file "*rtl/common/rdm_ram_2p.sv" -match "*ALLOW_COLLISION*" // read only by the bound collision checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_sched_if.sv" -match "*sample_count*"  // items carry the low 16 bits of the stamp
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_dec_out_if.sv" -match "*hdr*"        // the output needs only the channel and kind of an item
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_out_ctl_if.sv" -match "*drop_ch*"    // drops are counted for all channels together
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_shadow_rd_if.sv" -match "*'ch'*"        // channel fields are sized for the large build
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_park_if.sv" -match "*report_ch*"        // channel fields are sized for the large build
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_frm_evt_if.sv" -match "*fade_ch*"       // channel fields are sized for the large build
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_dil_rd_if.sv" -match "*'ch'*"           // channel fields are sized for the large build
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_out_ctl_if.sv" -match "*_ch'*"          // channel fields are sized for the large build
lint_off -rule WIDTHTRUNC -file "*rtl/*/rdm_*_chk.sv" -match "*Bit extraction of*"   // checkers index per-channel arrays with the full channel field, whose range they assert
lint_off -rule WIDTHTRUNC -file "*rtl/*/rdm_*_bind.sv" -match "*Bit extraction of*"  // binds index per-channel arrays with the full channel field, whose range the checker asserts
