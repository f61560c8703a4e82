package gold_otp_pkg;

  typedef enum int {
    FAIL_NONE,
    FAIL_SLVERR,
    FAIL_CORRUPT,
    FAIL_ZERO_SEED,
    FAIL_STALL
  } fail_e;

endpackage
