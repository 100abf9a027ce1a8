rtl/div/kdy_div.v
