+define+RK_FILTER_TB_ENTRIES=64
