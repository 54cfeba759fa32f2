// Types shared inside the spray unit
package aln_spray_pkg;

  import aln_pkg::*;

  // Decision slots, one for each lane. Data cells take slots 0 and 1, and the
  // control slot takes rescued, copied and control cells.
  localparam int unsigned SpraySlots = SprayLanes;
  localparam int unsigned SprayControlSlot = 2;

  // Turn-back queue. Every cell in the output stage holds a place here in
  // case its link goes down, so it holds two output stages.
  localparam int unsigned SprayTurnDepth = 2 * SprayLanes;

  // A copied cell avoids its own link until it has waited this long in the
  // decision slot or at the head of the turn-back queue. It is the reader's
  // give-up on a stalled copy, and it bounds how much longer a copied cell
  // can hold lane 2 than a cell without a tag would.
  localparam int unsigned SprayCopyWaitLimit = 16;
  localparam int unsigned SprayCopyWaitBits = $clog2(SprayCopyWaitLimit + 1);

  // The only header fields the choice reads. The control keeps them beside
  // every cell that the cell store holds.
  typedef struct packed {
    aln_card_t               dst_card;
    logic [LenWordsBits-1:0] len_words;
  } aln_spray_header_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic aln_spray_header_t spray_header(aln_word_t first_word);
    aln_cell_hdr_t header;
    header = cell_header(first_word);
    return '{dst_card: header.dst_card, len_words: header.len_words};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic aln_link_mask_t spray_mask(aln_card_t card,
                                                aln_link_mask_t [NumCards-1:0] masks);
    if (32'(card) < NumCards) begin
      return masks[card[CardIndexBits-1:0]];
    end
    return '0;
  endfunction

  // The mask without the copied-from link, while that leaves a link and the
  // cell has not waited out the limit
  function automatic aln_link_mask_t spray_copy_mask(aln_link_mask_t mask, aln_copy_tag_t tag,
                                                     logic waited);
    aln_link_mask_t others;
    others = mask & ~(aln_link_mask_t'(1) << tag.link);
    return (tag.valid && !waited && others != '0) ? others : mask;
  endfunction

endpackage
