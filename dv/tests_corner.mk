CORNER_TESTS := corner_err_same_cycle corner_err_pairs corner_credit_same_cycle \
  corner_epoch_forward
