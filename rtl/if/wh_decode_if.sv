// wh_decode_if: decode (ID) to rename (RN1), WIDTH decoded instructions a cycle.
//
// Same rules as wh_fetch_if: slots in program order, all-or-nothing transfer when ready,
// content dropped on a flush or redirect. ready is low when rename or dispatch stalls.
interface wh_decode_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_core_pkg::*;

  logic [WIDTH-1:0] valid;
  dec_uop_t [WIDTH-1:0] uop;
  logic ready;

  modport decode(output valid, uop, input ready);
  modport rename(input valid, uop, output ready);
endinterface
