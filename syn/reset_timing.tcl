# The reset tree is buffered by now, so the reset input is timed again from here to sign-off.
unset_path_exceptions -from [get_ports rst_n]
