dv/model/dsd_model_pkg.sv
dv/model/dsd_model_constellation.cpp
dv/model/dsd_model_records.cpp
dv/model/dsd_model_search.cpp
dv/model/dsd_model_apri.cpp
dv/model/dsd_model_qr.cpp
dv/model/dsd_model_rotate.cpp
dv/model/dsd_model_job.cpp
dv/model/dsd_model_health.cpp
dv/model/dsd_model_dpi.cpp
