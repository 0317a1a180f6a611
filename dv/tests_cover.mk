COVER_TESTS := cover_scopes cover_credits cover_full cover_releases cover_retire cover_link_beat \
  cover_atomic_errors cover_atomic_paths cover_dr4_pending
