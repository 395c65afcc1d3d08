${URN_ROOT}/dv/model/urn_model.c
${URN_ROOT}/dv/model/urn_m_regs.c
${URN_ROOT}/dv/model/urn_m_fe.c
${URN_ROOT}/dv/model/urn_m_skew.c
${URN_ROOT}/dv/model/urn_m_interp.c
${URN_ROOT}/dv/model/urn_m_timing.c
${URN_ROOT}/dv/model/urn_m_align.c
${URN_ROOT}/dv/model/urn_m_track.c
${URN_ROOT}/dv/model/urn_m_comb.c
${URN_ROOT}/dv/model/urn_m_adapt.c
${URN_ROOT}/dv/model/urn_m_pdet.c
${URN_ROOT}/dv/model/urn_m_seq.c
${URN_ROOT}/dv/model/urn_m_obuf.c
${URN_ROOT}/dv/model/urn_m_mon.c
${URN_ROOT}/dv/unit/model/tb_model.sv
