bind jg_sec jg_sec_props #(
    .Cfg  (Cfg),
    .mnt_t(mnt_t)
) u_sec_props (.*);
