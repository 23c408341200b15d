package ugr_xor_pkg;

  import ugr_pkg::*;

  typedef logic [STRIPE_COUNT_W-1:0] stripe_count_t;
  typedef logic [STRIPE_DIES-1:0] die_mask_t;

  typedef struct packed {
    stripe_state_e            state;
    logic [STRIPE_GEN_W-1:0]  generation;
    stripe_count_t            expected;
    stripe_count_t            reserved;
    stripe_count_t            accumulated;
    stripe_count_t            failed;
    die_mask_t                dies;
    logic                     written;
    logic [COL_W-1:0]         cols;
    logic [STRIPE_LIVE_W-1:0] live;
    logic                     target;
    tag_t                     target_tag;
    logic                     sealed;
  } xor_slot_t;

  typedef struct packed {
    logic                    bound;
    stripe_role_e            role;
    stripe_slot_t            slot;
    logic [STRIPE_DIE_W-1:0] die;
    logic                    accepted;
  } xor_job_t;

endpackage
