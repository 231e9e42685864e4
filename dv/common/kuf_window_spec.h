// Empty window of the reference model, for the testbenches that build their own
#pragma once

#include "kuf_model.h"

inline kuf::WindowSpec empty_window(int distance, int layers, int commit, bool final,
                                    bool code_capacity) {
  kuf::WindowSpec spec;
  spec.distance = distance;
  spec.layers = layers;
  spec.commit_layers = commit;
  spec.final = final;
  spec.code_capacity = code_capacity;
  spec.defects.assign(layers, kuf::TileBits());
  return spec;
}
