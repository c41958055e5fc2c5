bind jg_sba_pool jg_sba_pool_props #(.Cfg(Cfg)) u_pool_props (.*);
