package ugr_fv_pkg;

  // states of a tag in the formal models
  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_WAITING,
    TAG_LIVE,
    TAG_DONE
  } tag_state_e;

endpackage
