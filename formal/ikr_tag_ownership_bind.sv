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
    .waiting           (u_state.waiting),
    .free_head_valid   (u_free_list.head_valid),
    .free_storage      (u_free_list.storage),
    .free_read_pointer (u_free_list.read_pointer),
    .free_write_pointer(u_free_list.write_pointer),
    .quarantine_head_valid(u_quarantine.head_valid),
    .quarantine_storage(u_quarantine.storage),
    .quarantine_read_pointer(u_quarantine.read_pointer),
    .quarantine_write_pointer(u_quarantine.write_pointer)
);
