WERR_TESTS := refuse_on_request write_error_remote_wg
