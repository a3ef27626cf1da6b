+define+CF_TB_COVERAGE_BUILD
-f ${CF_ROOT}/dv/top/tb_cf_top.f
