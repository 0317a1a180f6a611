COVER_TESTS := cover_scopes cover_credits cover_full cover_releases cover_retire
