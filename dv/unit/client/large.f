+define+RK_CLIENT_TB_CACHE_BYTES=65536
