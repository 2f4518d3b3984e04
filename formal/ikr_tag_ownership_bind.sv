// Tag ownership checker, bound into every tag tracker
bind ikr_tag_tracker ikr_tag_ownership_checker #(
    .Cfg(Cfg)
) u_tag_ownership_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .filled            (filled),
    .free_push         (free_push),
    .free_push_tag     (free_push_tag),
    .grant             (grant),
    .free_head         (free_head),
    .release_valid     (release_valid),
    .release_tag       (release_tag),
    .release_quarantine(release_quarantine),
    .quarantine_exit   (quarantine_exit),
    .quarantine_head   (quarantine_head),
    .free_count        (free_count),
    .quarantine_count  (quarantine_count),
    .outstanding       (outstanding),
    .waiting           (u_state.waiting)
);
