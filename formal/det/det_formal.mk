# Detector proofs at the detector's formal configuration
FORMAL_PROOFS += \
  det_merge:300 \
  det_handshake:300 \
  det_slots:300 \
  det_windows:300 \
  det_engine:600 \
  det_banks:300 \
  det_stream:600 \
  det_latency:900 \
  det_commit:900
