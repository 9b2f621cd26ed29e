# Keep FSM extraction off in hierarchical synthesis as well, whose first synth pass ignores SYNTH_ARGS
setattr -set fsm_encoding {"none"} w:*
