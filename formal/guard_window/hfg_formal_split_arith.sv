// Booker adder proof
module hfg_formal_split_arith
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
(
    input fine_t     free_fine,
    input duration_t free_duration,
    input bt_t       free_offset,
    input bt_t       free_time,
    input fine_t     free_other,
    input logic      free_carry,
    input duration_t free_sum,
    input duration_t free_carry_word
);

  duration_pair_t words;

  assign words.sum   = free_sum;
  assign words.carry = free_carry_word;

  // Segmented and split sums and differences equal the plain ones
  always_comb begin
    assert (fine_add(free_fine, free_other, free_carry) ==
            free_fine + free_other + fine_t'(free_carry));
    assert (bt_sum(free_time, free_offset) == free_time + free_offset);
    assert (fine_time_difference(free_time, free_duration) ==
            bt_to_fine(free_time) - fine_t'(free_duration));
    assert (fine_time_sum(free_time, free_duration) ==
            bt_to_fine(free_time) + fine_t'(free_duration));
    assert (fine_time_words_sum(free_time, words) ==
            bt_to_fine(free_time) + fine_t'(free_sum) + fine_t'(free_carry_word));
    assert (fine_split_join(fine_split_sum(free_fine, free_duration, free_offset)) ==
            free_fine + fine_t'(free_duration) + bt_to_fine(free_offset));
    assert (fine_split_join(fine_split_difference(free_fine, free_duration, free_offset)) ==
            free_fine - fine_t'(free_duration) - bt_to_fine(free_offset));
    assert (bt_difference(free_time, free_offset) == free_time - free_offset);
  end

endmodule
