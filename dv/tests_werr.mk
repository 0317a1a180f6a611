WERR_TESTS := refuse_on_request write_error_remote_wg write_inplace_error \
  atomic_identity_behind_error
