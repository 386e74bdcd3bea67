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

// RANDOM-ACCESS DEMODULATOR
lint_off -rule UNUSEDPARAM -file "*rtl/common/rdm_ra_pkg.sv"         // shared constants, each unit uses only its own
lint_off -rule UNUSEDPARAM -file "*rtl/common/rdm_ra_tables_pkg.sv"  // pulse tables, each unit reads only its own
lint_off -rule VARHIDDEN -file "*rtl/common/rdm_ra_cfg_if.sv" -match "*'cfg'*"  // the ports named cfg carry a member named cfg
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_ra_*_if.sv" -match "*'cfg'*"   // every link carries the whole carrier set, and each unit reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_ra_*_if.sv" -match "*'cand'*"  // the candidate's metric orders the detector's output only
lint_off -rule UNUSEDSIGNAL -file "*rtl/ra_acc/rdm_ra_acc.sv" -match "*'header'*"  // reserved header bits are ignored on reception
lint_off -rule UNUSEDSIGNAL -file "*rtl/ra_dem/rdm_ra_front.sv" -match "*'rotate_?'*"  // the rotated rails stay below 2^15, so the rotator's two top bits are never used
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_out_ctl_if.sv" -match "*'close_*"  // random-access control counts no false alarms, so it takes no close events
lint_off -rule WIDTHTRUNC -file "*rtl/chan/rdm_chan_fir.sv" -match "*expects 6 bits*"  // at one channel the channel bit of a delay-line address is always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/rdm_chan_fir.sv" -match "*'line_write_addr'[6]*"  // at one channel the channel bit of a delay-line address is always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rdm_ra_can_if.sv" -match "*'refined'*"  // the refined estimates are read by the canceller's testbench, not at the top level
