// Transaction-level reference model of the link partner side
package ikr_model_pkg;
  import ikr_pkg::*;

  typedef class ikr_link_partner;
  typedef class ikr_partner_lanes;

  // Model checks that fail count here, so the test verdict sees them
  int unsigned ikr_model_errors;

  function automatic void ikr_model_error(string message);
    ikr_model_errors++;
    $error("%s", message);
  endfunction

  `include "ikr_flit_codec.svh"
  `include "ikr_codec_vectors.svh"
  `include "ikr_tlp.svh"
  `include "ikr_partner_knobs.svh"
  `include "ikr_lane_blocks.svh"
  `include "ikr_channel.svh"
  `include "ikr_completer.svh"
  `include "ikr_requester.svh"
  `include "ikr_replay_tx.svh"
  `include "ikr_replay_rx.svh"
  `include "ikr_link_partner.svh"
  `include "ikr_partner_lanes.svh"
  `include "ikr_pipe_phy.svh"
endpackage
