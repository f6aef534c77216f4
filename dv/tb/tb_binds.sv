// Protocol checkers bound into the design

bind cur_merge cur_merge_order_props #(.Cfg(Cfg)) u_order_props (.*);
bind cur_split cur_split_credit_props #(.Cfg(Cfg)) u_credit_props (.*);
bind cur_cache_state cur_cache_victim_props #(
    .Sets    (Sets),
    .HitDepth(HitDepth)
) u_victim_props (.*);
bind cur_cache cur_cache_checks #(.Cfg(Cfg)) u_checks (.*);
