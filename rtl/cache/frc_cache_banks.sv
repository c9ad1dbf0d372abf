// ============================================================================
// frc_cache_banks.sv : tile row data banks of the reference cache
// ============================================================================

`include "frc_assert.svh"

module frc_cache_banks
  import frc_pkg::*;
  import frc_cache_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input logic clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the assertions use the reset.
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // window reads, which alone make a bank busy for the fill writes
    input  logic             [    NumPorts-1:0][NumSlots-1:0] read_en_i,
    input  frc_cache_dbank_t [    NumPorts-1:0][NumSlots-1:0] read_bank_i,
    input  frc_cache_entry_t [    NumPorts-1:0][NumSlots-1:0] read_entry_i,
    output logic             [NumDataBanks-1:0]               read_busy_o,
    output frc_cache_row_t   [NumDataBanks-1:0]               read_data_o,

    // tile port reads, granted per bank
    input logic             [NumDataBanks-1:0] tile_en_i,
    input frc_cache_entry_t [NumDataBanks-1:0] tile_entry_i,

    // fill writes
    input logic             write_i,
    input frc_cache_dbank_t write_bank_i,
    input frc_cache_entry_t write_entry_i,
    input frc_cache_row_t   write_data_i
);

  localparam int unsigned NumReaders = NumPorts * NumSlots;

  for (genvar bank = 0; bank < NumDataBanks; bank++) begin : gen_bank
    logic             [NumReaders-1:0] hit;
    logic                              tile_hit;
    frc_cache_entry_t                  read_entry;
    logic                              write;
    frc_cache_row_t                    write_data;

    always_comb begin
      read_entry = '0;
      tile_hit   = tile_en_i[bank];
      if (tile_hit) begin
        read_entry = tile_entry_i[bank];
      end
      for (int port = 0; port < NumPorts; port++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          hit[port*NumSlots+slot] = read_en_i[port][slot]
                                    && read_bank_i[port][slot] == frc_cache_dbank_t'(bank);
          if (hit[port*NumSlots+slot]) begin
            read_entry = read_entry | read_entry_i[port][slot];
          end
        end
      end
    end

    assign read_busy_o[bank] = |hit;
    assign write             = write_i && write_bank_i == frc_cache_dbank_t'(bank);

    // Each data bit would otherwise drive a pin on every macro of all 32
    // banks. Gating it with the bank number gives each bank a net of its own,
    // and a bank that is not written sees no toggle.
    assign write_data        = write_bank_i == frc_cache_dbank_t'(bank) ? write_data_i : '0;

    frc_ram_1p #(
        .Width(RowDataBits),
        .Depth(NumEntries)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni  (rst_ni),
        .req_i  (read_busy_o[bank] || tile_hit || write),
        .we_i   (write),
        .addr_i (write ? write_entry_i : read_entry),
        .wdata_i(write_data),
        .rdata_o(read_data_o[bank])
    );

    `FRC_ASSERT(OneReader, $onehot0({hit, tile_hit}))
    `FRC_ASSERT(ReadOrWrite, !((read_busy_o[bank] || tile_hit) && write))
  end

endmodule
