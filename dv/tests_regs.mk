REGS_TESTS := regs_access regs_counters regs_illegal link_read_error link_ack_error \
  link_unknown_tag link_unknown_tag_next reset_traffic
LINK_TESTS := link_beat_break link_beat_break_double link_ack_storm link_release_error sys_ack_error
REGS_TESTS += $(LINK_TESTS)
