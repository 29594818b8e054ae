#pragma once

#include "alp_model_barrier.h"
#include "alp_model_ecc.h"
#include "alp_model_mem.h"
#include "alp_model_place.h"
#include "alp_model_types.h"
