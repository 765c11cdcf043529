# gatesyn settings for the layout runs, as in synth.sh
set_reset_inputs rst_n
set_design_rules -same_polarity
