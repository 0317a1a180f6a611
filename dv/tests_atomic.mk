ATOMIC_TESTS := atomic_hot_counter atomic_hot_release atomic_load_pending atomic_dr1_fill \
  atomic_dr4_release atomic_store_reduce atomic_dr13_drain atomic_return atomic_illegal \
  atomic_random atomic_hot_counter_remote atomic_random_remote atomic_ret_error atomic_ack_error \
  atomic_reset
