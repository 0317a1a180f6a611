WERR_TESTS := refuse_on_request
