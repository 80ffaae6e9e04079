dv/model/csl_acq_model.cpp
dv/model/csl_model.cpp
dv/siggen/siggen.cpp
dv/siggen/codes.cpp
