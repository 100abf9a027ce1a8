// Golden program replay
#ifndef TB_GOLDEN_H
#define TB_GOLDEN_H

#include <cstdint>
#include <string>

#include "kdy_model.h"
#include "tb_program.h"

namespace tb {

bool golden_active();
void golden_load(Builder& builder, const std::string& replay, const std::string& result);
void golden_fill(kdy::Memory& memory);
void golden_response(size_t step, const kdy::Response& response);
void golden_write(size_t step, int eg, uint16_t enables, const uint8_t* data);
bool golden_finish(const kdy::Memory& memory);

}  // namespace tb

#endif
